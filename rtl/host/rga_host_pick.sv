// Round-robin pick over groups of requests, fixed priority inside a group
module rga_host_pick #(
    parameter  int unsigned WIDTH       = 256,
    parameter  int unsigned GROUP       = 16,
    localparam int unsigned GROUPS      = WIDTH / GROUP,
    localparam int unsigned INDEX_WIDTH = $clog2(WIDTH),
    localparam int unsigned GROUP_WIDTH = (GROUPS > 1) ? $clog2(GROUPS) : 1,
    localparam int unsigned SLOT_WIDTH  = $clog2(GROUP)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic [      WIDTH-1:0] pick_request,
    input  logic                   pick_enable,
    output logic                   pick_valid,
    output logic [INDEX_WIDTH-1:0] pick_index
);

  logic [GROUPS-1:0] group_any;
  logic [GROUPS-1:0][SLOT_WIDTH-1:0] group_slot;
  logic [GROUPS-1:0] group_after;
  logic [GROUP_WIDTH-1:0] last_group_q;
  logic [GROUP_WIDTH-1:0] chosen_group;
  logic [GROUP_WIDTH-1:0] first_after;
  logic [GROUP_WIDTH-1:0] first_any;
  logic found_after;
  logic found_any;

  // First request inside each group
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    logic [GROUP-1:0] slice;

    assign slice = pick_request[g*GROUP+:GROUP];
    assign group_any[g] = (slice != '0);

    always_comb begin
      group_slot[g] = '0;
      for (int i = GROUP - 1; i >= 0; i--) begin
        if (slice[i]) begin
          group_slot[g] = SLOT_WIDTH'(i);
        end
      end
    end

    if (g == 0) begin : g_first
      assign group_after[g] = 1'b0;
    end else begin : g_later
      assign group_after[g] = group_any[g] && (GROUP_WIDTH'(g) > last_group_q);
    end
  end

  // First group after the last winner, else the first group
  always_comb begin
    first_after = '0;
    first_any   = '0;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (group_after[g]) begin
        first_after = GROUP_WIDTH'(g);
      end
      if (group_any[g]) begin
        first_any = GROUP_WIDTH'(g);
      end
    end
  end

  assign found_after = (group_after != '0);
  assign found_any = (group_any != '0);
  assign chosen_group = found_after ? first_after : first_any;

  assign pick_valid = pick_enable && found_any;

  if (GROUPS > 1) begin : g_index
    assign pick_index = {chosen_group, group_slot[chosen_group]};
  end else begin : g_single
    assign pick_index = group_slot[0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_group_q <= '0;
    end else if (pick_valid) begin
      last_group_q <= chosen_group;
    end
  end

endmodule
