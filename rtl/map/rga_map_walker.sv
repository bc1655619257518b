// Map-table stripe traffic of the map cache. We issue one read per MSHR
// that still needs its stripe, check the inline RS(80,64) check bytes of
// every returning stripe by encoding its 64 data bytes again, and hand the
// line back with an error flag. Dirty lines leave through a two-stage
// encoder toward the stripe's subchannel.
module rga_map_walker
  import rga_pkg::*;
  import rga_chan_pkg::*;
  import rga_map_pkg::*;
#(
    parameter rga_cfg_t CFG = CFG_DEFAULT,
    localparam int unsigned SUBS = CFG.subchannels,
    localparam int unsigned SUB_BITS = $clog2(SUBS)
) (
    input logic clk,
    input logic rst_n,

    // MSHRs waiting for their stripe
    input  logic         [MAP_MSHRS-1:0] map_walk_pending,
    input  line_number_t [MAP_MSHRS-1:0] map_walk_line,
    output logic         [MAP_MSHRS-1:0] walk_map_issued,

    // Checked stripes back to the cache
    output logic      walk_map_fill_valid,
    input  logic      map_walk_fill_ready,
    output mshr_t     walk_map_fill_mshr,
    output map_line_t walk_map_fill_line,
    output logic      walk_map_fill_error,

    // Dirty lines to write back
    input  logic         map_walk_write_valid,
    output logic         walk_map_write_ready,
    input  line_number_t map_walk_write_line,
    input  map_line_t    map_walk_write_data,

    // Subchannel metadata queues
    output logic            map_chan_read_valid [SUBS],
    input  logic            map_chan_read_ready [SUBS],
    output chan_meta_read_t map_chan_read       [SUBS],
    input  logic            chan_map_rsp_valid  [SUBS],
    output logic            chan_map_rsp_ready  [SUBS],
    input  chan_meta_rsp_t  chan_map_rsp        [SUBS],
    output logic            map_chan_write_valid[SUBS],
    input  logic            map_chan_write_ready[SUBS],
    output stripe_write_t   map_chan_write      [SUBS]
);

  typedef logic [SUB_BITS-1:0] sub_index_t;

  function automatic sub_index_t line_sub(input line_number_t line);
    return line[SUB_BITS-1:0];
  endfunction

  function automatic stripe_addr_t line_addr(input line_number_t line);
    return stripe_addr_t'(line) >> SUB_BITS;
  endfunction

  // Read issue, lowest pending MSHR per subchannel into a held register
  logic [SUBS-1:0][MAP_MSHRS-1:0] pending_by_sub;
  logic [SUBS-1:0] read_found;
  mshr_t [SUBS-1:0] read_mshr;
  logic [SUBS-1:0] read_load;
  logic [SUBS-1:0] read_valid_q;
  logic [SUBS-1:0] read_ready;
  chan_meta_read_t [SUBS-1:0] read_offer_q;

  always_comb begin
    for (int sub = 0; sub < SUBS; sub++) begin
      read_found[sub] = 1'b0;
      read_mshr[sub]  = '0;
      for (int mshr = 0; mshr < MAP_MSHRS; mshr++) begin
        pending_by_sub[sub][mshr] = map_walk_pending[mshr] &&
            (line_sub(map_walk_line[mshr]) == sub_index_t'(sub));
      end
      for (int mshr = MAP_MSHRS - 1; mshr >= 0; mshr--) begin
        if (pending_by_sub[sub][mshr]) begin
          read_found[sub] = 1'b1;
          read_mshr[sub]  = mshr_t'(mshr);
        end
      end
      read_ready[sub] = map_chan_read_ready[sub];
      read_load[sub]  = read_found[sub] && (!read_valid_q[sub] || read_ready[sub]);
    end
  end

  always_comb begin
    walk_map_issued = '0;
    for (int sub = 0; sub < SUBS; sub++) begin
      if (read_load[sub]) begin
        walk_map_issued[read_mshr[sub]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= '0;
    end else begin
      for (int sub = 0; sub < SUBS; sub++) begin
        if (!read_valid_q[sub] || read_ready[sub]) begin
          read_valid_q[sub] <= read_found[sub];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int sub = 0; sub < SUBS; sub++) begin
      if (read_load[sub]) begin
        read_offer_q[sub].id   <= meta_id_t'(read_mshr[sub]);
        read_offer_q[sub].addr <= line_addr(map_walk_line[read_mshr[sub]]);
      end
    end
  end

  always_comb begin
    for (int sub = 0; sub < SUBS; sub++) begin
      map_chan_read_valid[sub] = read_valid_q[sub];
      map_chan_read[sub] = read_offer_q[sub];
    end
  end

  // Response pick, round robin over subchannels
  logic [SUB_BITS-1:0] rsp_pointer_q;
  logic rsp_found;
  logic [SUB_BITS-1:0] rsp_sub;
  logic check_in_ready;

  always_comb begin
    rsp_found = 1'b0;
    rsp_sub   = rsp_pointer_q;
    for (int step = SUBS - 1; step >= 0; step--) begin
      if (chan_map_rsp_valid[SUB_BITS'(32'(rsp_pointer_q)+step)]) begin
        rsp_found = 1'b1;
        rsp_sub   = SUB_BITS'(32'(rsp_pointer_q) + step);
      end
    end
    for (int sub = 0; sub < SUBS; sub++) begin
      chan_map_rsp_ready[sub] = check_in_ready && rsp_found && (rsp_sub == SUB_BITS'(sub));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_pointer_q <= '0;
    end else if (rsp_found && check_in_ready) begin
      rsp_pointer_q <= rsp_sub + 1'b1;
    end
  end

  // Check stage 1: stripe registered
  logic check_valid_s1;
  mshr_t check_mshr_s1;
  stripe_data_t check_data_s1;
  map_check_t check_expect_s1;
  logic check_ready_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid_s1 <= 1'b0;
    end else if (check_in_ready) begin
      check_valid_s1 <= rsp_found;
    end
  end

  always_ff @(posedge clk) begin
    if (check_in_ready && rsp_found) begin
      check_mshr_s1 <= mshr_t'(chan_map_rsp[rsp_sub].id);
      check_data_s1 <= chan_map_rsp[rsp_sub].data;
    end
  end

  rga_map_rsenc read_encoder (
      .message(check_data_s1[MAP_LINE_BITS-1:0]),
      .check  (check_expect_s1)
  );

  // Check stage 2: verdict registered
  logic fill_valid_s2;
  logic [MAP_ENTRIES_PER_STRIPE-1:0][MAP_ENTRY_BYTES*8-1:0] poisoned_line;
  map_entry_t poisoned_entry;

  assign check_ready_s1 = !fill_valid_s2 || map_walk_fill_ready;
  assign check_in_ready = !check_valid_s1 || check_ready_s1;

  // An uncorrectable stripe installs zero-mode entries with poison set
  always_comb begin
    poisoned_entry = '0;
    poisoned_entry.mode = MODE_ZERO;
    poisoned_entry.poison = 1'b1;
    for (int entry = 0; entry < MAP_ENTRIES_PER_STRIPE; entry++) begin
      poisoned_line[entry] = poisoned_entry;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_valid_s2 <= 1'b0;
    end else if (check_ready_s1) begin
      fill_valid_s2 <= check_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (check_ready_s1 && check_valid_s1) begin
      walk_map_fill_mshr <= check_mshr_s1;
      walk_map_fill_error <= (check_expect_s1 != check_data_s1[STRIPE_BITS-1:MAP_LINE_BITS]);
      walk_map_fill_line <= (check_expect_s1 != check_data_s1[STRIPE_BITS-1:MAP_LINE_BITS]) ?
          map_line_t'(poisoned_line) : check_data_s1[MAP_LINE_BITS-1:0];
    end
  end

  assign walk_map_fill_valid = fill_valid_s2;

  // Write-back stage 1: line registered
  logic write_valid_s1;
  logic write_ready_s1;
  line_number_t write_line_s1;
  map_line_t write_data_s1;
  map_check_t write_check_s1;

  assign walk_map_write_ready = !write_valid_s1 || write_ready_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_s1 <= 1'b0;
    end else if (walk_map_write_ready) begin
      write_valid_s1 <= map_walk_write_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_map_write_ready && map_walk_write_valid) begin
      write_line_s1 <= map_walk_write_line;
      write_data_s1 <= map_walk_write_data;
    end
  end

  rga_map_rsenc write_encoder (
      .message(write_data_s1),
      .check  (write_check_s1)
  );

  // Write-back stage 2: stripe toward its subchannel
  logic write_valid_s2;
  logic write_ready_s2;
  sub_index_t write_sub_s2;
  stripe_write_t write_stripe_s2;

  logic [SUBS-1:0] write_ready;

  always_comb begin
    for (int sub = 0; sub < SUBS; sub++) begin
      write_ready[sub] = map_chan_write_ready[sub];
    end
  end

  assign write_ready_s2 = !write_valid_s2 || write_ready[write_sub_s2];
  assign write_ready_s1 = write_ready_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_s2 <= 1'b0;
    end else if (write_ready_s2) begin
      write_valid_s2 <= write_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (write_ready_s2 && write_valid_s1) begin
      write_sub_s2 <= line_sub(write_line_s1);
      write_stripe_s2.kind <= JOB_MAP_WRITE;
      write_stripe_s2.addr <= line_addr(write_line_s1);
      write_stripe_s2.data <= {write_check_s1, write_data_s1};
      write_stripe_s2.last <= 1'b1;
    end
  end

  always_comb begin
    for (int sub = 0; sub < SUBS; sub++) begin
      map_chan_write_valid[sub] = write_valid_s2 && (write_sub_s2 == sub_index_t'(sub));
      map_chan_write[sub] = write_stripe_s2;
    end
  end

endmodule
