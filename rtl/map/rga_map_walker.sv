// Map-table stripe traffic of the map cache. We issue one read per MSHR
// that still needs its stripe and check the inline RS(80,64) check bytes of
// every returning stripe by encoding its 64 data bytes again. A stripe that
// fails goes to the shared RS decoder, which corrects up to eight symbols
// blind. An uncorrectable stripe is read once more, and if it fails again the
// line goes back as four poisoned entries with an error flag. Dirty lines
// leave through a two-stage encoder toward the stripe's subchannel.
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
    output logic      walk_map_corrected,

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
    output stripe_write_t   map_chan_write      [SUBS],

    // Shared RS decoder
    output logic                       walk_rsdec_valid,
    input  logic                       rsdec_walk_ready,
    output rga_integ_pkg::rs_request_t walk_rsdec_request,
    input  logic                       rsdec_walk_valid,
    input  rga_integ_pkg::rs_result_t  rsdec_walk_result
);

  typedef logic [SUB_BITS-1:0] sub_index_t;

  // Decoded stripes waiting to leave, each a fixed line or a failure
  localparam int unsigned FIX_DEPTH = 4;
  localparam int unsigned FIX_COUNT_WIDTH = $clog2(FIX_DEPTH + 1);

  typedef struct packed {
    mshr_t mshr;
    logic failed;
    map_line_t line;
  } fix_entry_t;

  function automatic sub_index_t line_sub(input line_number_t line);
    return line[SUB_BITS-1:0];
  endfunction

  function automatic stripe_addr_t line_addr(input line_number_t line);
    return stripe_addr_t'(line) >> SUB_BITS;
  endfunction

  // Second reads of uncorrectable stripes, from the head of the fix queue
  logic retry_valid;
  mshr_t retry_mshr;
  sub_index_t retry_sub;
  logic retry_go;

  // Read issue, lowest pending MSHR per subchannel into a held register.
  // A second read goes ahead of new ones.
  logic [SUBS-1:0][MAP_MSHRS-1:0] pending_by_sub;
  logic [SUBS-1:0] read_found;
  logic [SUBS-1:0] read_retry;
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
      read_retry[sub] = retry_valid && (retry_sub == sub_index_t'(sub));
      if (read_retry[sub]) begin
        read_mshr[sub] = retry_mshr;
      end
      read_ready[sub] = map_chan_read_ready[sub];
      read_load[sub]  = (read_retry[sub] || read_found[sub]) && (!read_valid_q[sub] || read_ready[sub]);
    end
  end

  always_comb begin
    walk_map_issued = '0;
    for (int sub = 0; sub < SUBS; sub++) begin
      if (read_load[sub] && !read_retry[sub]) begin
        walk_map_issued[read_mshr[sub]] = 1'b1;
      end
    end
  end

  assign retry_go = read_load[retry_sub] && read_retry[retry_sub];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= '0;
    end else begin
      for (int sub = 0; sub < SUBS; sub++) begin
        if (!read_valid_q[sub] || read_ready[sub]) begin
          read_valid_q[sub] <= read_found[sub] || read_retry[sub];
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

  // Check stage 2: clean stripes registered, failing ones to the decoder
  logic mismatch_s1;
  logic fill_valid_s2;
  logic fill_take_s2;
  mshr_t fill_mshr_s2;
  map_line_t fill_line_s2;
  logic fix_room;

  assign mismatch_s1 = (check_expect_s1 != check_data_s1[STRIPE_BITS-1:MAP_LINE_BITS]);
  assign check_ready_s1 = mismatch_s1 ? (fix_room && rsdec_walk_ready) :
      (!fill_valid_s2 || fill_take_s2);
  assign check_in_ready = !check_valid_s1 || check_ready_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_valid_s2 <= 1'b0;
    end else if (!fill_valid_s2 || fill_take_s2) begin
      fill_valid_s2 <= check_valid_s1 && !mismatch_s1;
    end
  end

  always_ff @(posedge clk) begin
    if ((!fill_valid_s2 || fill_take_s2) && check_valid_s1 && !mismatch_s1) begin
      fill_mshr_s2 <= check_mshr_s1;
      fill_line_s2 <= check_data_s1[MAP_LINE_BITS-1:0];
    end
  end

  // Blind decode of failing stripes
  // Results cannot stall, so a stripe enters only with a free slot in the
  // fix queue for it and for every stripe still in the decoder.
  logic decode_in;
  logic decode_take;
  logic decode_out;
  mshr_t decode_out_mshr;
  map_line_t decode_out_data;
  rga_integ_pkg::rs_status_e decode_out_status;
  logic [FIX_COUNT_WIDTH-1:0] decode_count_q;
  logic [FIX_COUNT_WIDTH-1:0] fix_count;

  assign fix_room = (32'(decode_count_q) + 32'(fix_count)) < FIX_DEPTH;
  assign decode_in = check_valid_s1 && mismatch_s1 && fix_room;

  assign decode_take = decode_in && rsdec_walk_ready;

  assign walk_rsdec_valid = decode_in;
  assign walk_rsdec_request.codeword = check_data_s1;
  assign walk_rsdec_request.group = '0;
  assign walk_rsdec_request.erase = 1'b0;
  assign walk_rsdec_request.device = '0;
  assign walk_rsdec_request.tag = rga_integ_pkg::rs_tag_t'(check_mshr_s1);

  assign decode_out = rsdec_walk_valid;
  assign decode_out_data = map_line_t'(rsdec_walk_result.data);
  assign decode_out_status = rsdec_walk_result.status;
  assign decode_out_mshr = mshr_t'(rsdec_walk_result.tag);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decode_count_q <= '0;
    end else if (decode_take != decode_out) begin
      decode_count_q <= decode_take ? decode_count_q + 1'b1 : decode_count_q - 1'b1;
    end
  end

  // Fix queue
  fix_entry_t fix_in;
  logic fix_valid;
  logic fix_pop;
  fix_entry_t fix_head;

  assign fix_in.mshr   = decode_out_mshr;
  assign fix_in.failed = (decode_out_status == rga_integ_pkg::RS_UNCORRECTABLE);
  assign fix_in.line   = decode_out_data;

  rga_fifo #(
      .DEPTH (FIX_DEPTH),
      .data_t(fix_entry_t)
  ) fix_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (decode_out),
      .in_ready  (),
      .in_data   (fix_in),
      .out_valid (fix_valid),
      .out_ready (fix_pop),
      .out_data  (fix_head),
      .fifo_count(fix_count)
  );

  // A stripe fails for good only on its second read
  logic [MAP_MSHRS-1:0] retried_q;
  logic fix_fill;

  assign retry_valid = fix_valid && fix_head.failed && !retried_q[fix_head.mshr];
  assign retry_mshr = fix_head.mshr;
  assign retry_sub = line_sub(map_walk_line[fix_head.mshr]);
  assign fix_fill = fix_valid && !retry_valid;

  // Lines back to the cache, fixed ones first
  // An uncorrectable stripe installs zero-mode entries with poison set.
  logic [MAP_ENTRIES_PER_STRIPE-1:0][MAP_ENTRY_BYTES*8-1:0] poisoned_line;
  map_entry_t poisoned_entry;

  always_comb begin
    poisoned_entry = '0;
    poisoned_entry.mode = MODE_ZERO;
    poisoned_entry.poison = 1'b1;
    for (int entry = 0; entry < MAP_ENTRIES_PER_STRIPE; entry++) begin
      poisoned_line[entry] = poisoned_entry;
    end
  end

  assign walk_map_fill_valid = fix_fill || fill_valid_s2;
  assign walk_map_fill_mshr = fix_fill ? fix_head.mshr : fill_mshr_s2;
  assign walk_map_fill_error = fix_fill && fix_head.failed;
  assign walk_map_fill_line = !fix_fill ? fill_line_s2 :
      fix_head.failed ? map_line_t'(poisoned_line) : fix_head.line;
  assign fill_take_s2 = fill_valid_s2 && !fix_fill && map_walk_fill_ready;
  assign fix_pop = retry_go || (fix_fill && map_walk_fill_ready);
  assign walk_map_corrected = fix_fill && !fix_head.failed && map_walk_fill_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retried_q <= '0;
    end else begin
      for (int mshr = 0; mshr < MAP_MSHRS; mshr++) begin
        if (retry_go && (retry_mshr == mshr_t'(mshr))) begin
          retried_q[mshr] <= 1'b1;
        end else if (walk_map_fill_valid && map_walk_fill_ready &&
                     (walk_map_fill_mshr == mshr_t'(mshr))) begin
          retried_q[mshr] <= 1'b0;
        end
      end
    end
  end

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
