// Round-robin merge of several valid/ready sources into one registered output.
// The pick rotates past the last winner, and a source is taken whenever the
// output register is empty or drains in the same cycle, so one transfer per
// cycle goes through.
module rga_top_compress_merge #(
    parameter int unsigned INPUTS = 4,
    parameter type data_t = logic [31:0],
    localparam int unsigned INDEX_WIDTH = (INPUTS > 1) ? $clog2(INPUTS) : 1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic  [INPUTS-1:0] in_valid,
    output logic  [INPUTS-1:0] in_ready,
    input  data_t [INPUTS-1:0] in_data,
    output logic               out_valid,
    input  logic               out_ready,
    output data_t              out_data
);

  logic [INDEX_WIDTH-1:0] last_q;
  logic [INPUTS-1:0] above_last;
  logic [INPUTS-1:0] pick_after;
  logic [INPUTS-1:0] pick_onehot;
  logic [INDEX_WIDTH-1:0] pick_index;
  logic room;
  logic take;

  // Rotating priority
  always_comb begin
    for (int source = 0; source < INPUTS; source++) begin
      above_last[source] = (INDEX_WIDTH'(source) > last_q);
    end
  end

  always_comb begin
    pick_after  = in_valid & above_last;
    pick_onehot = '0;
    pick_index  = '0;
    for (int source = INPUTS - 1; source >= 0; source--) begin
      if (pick_after != '0) begin
        if (pick_after[source]) begin
          pick_onehot = INPUTS'(1) << source;
          pick_index  = INDEX_WIDTH'(source);
        end
      end else if (in_valid[source]) begin
        pick_onehot = INPUTS'(1) << source;
        pick_index  = INDEX_WIDTH'(source);
      end
    end
  end

  assign room = !out_valid || out_ready;
  assign take = (in_valid != '0) && room;
  assign in_ready = room ? pick_onehot : '0;

  // Output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      last_q    <= '0;
    end else begin
      if (room) begin
        out_valid <= take;
      end
      if (take) begin
        last_q <= pick_index;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      out_data <= in_data[pick_index];
    end
  end

endmodule
