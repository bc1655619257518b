// Page buffer: frame tags and state, lane arbitration, victim offers and eviction streams
//
// Requests enter at stage A, where the page is compared with every frame tag
// in flops and each lane is given its line RAM bank, reads first. The line
// store (rga_pbuf_lines) reads, merges and writes back the line at B and C.
// Eviction streams read one whole line per access and take any bank the host
// lanes and fills leave free, so they never hold up a host request.
module rga_pbuf
  import rga_pkg::*;
  import rga_pbuf_pkg::*;
#(
    parameter rga_cfg_t CFG = CFG_DEFAULT,
    localparam int unsigned FRAMES = CFG.frames,
    localparam int unsigned STREAMS = CFG.compressors,
    localparam int unsigned FRAME_BITS = $clog2(FRAMES),
    localparam int unsigned STREAM_BITS = (STREAMS > 1) ? $clog2(STREAMS) : 1,
    localparam int unsigned FREE_COUNT_WIDTH = FRAME_BITS + 1
) (
    input logic clk,
    input logic rst_n,

    // Configuration and status
    input  logic [FREE_LOW_WIDTH-1:0] csr_pbuf_free_low,
    input  logic                      alloc_pbuf_retry,
    input  logic                      top_pbuf_clear,
    output logic [FREE_LOW_WIDTH-1:0] pbuf_csr_free_frames,

    // Flush and invalidate
    input  logic cmd_pbuf_flush_start,
    input  logic cmd_pbuf_invalidate_start,
    output logic pbuf_cmd_flush_busy,
    output logic pbuf_cmd_invalidate_busy,
    output logic pbuf_top_marked,

    // Host reads
    input  logic           haz_pbuf_read_valid,
    output logic           pbuf_haz_read_ready,
    input  pbuf_read_req_t haz_pbuf_read,
    output logic           pbuf_haz_rsp_valid_c_q,
    output pbuf_read_rsp_t pbuf_haz_rsp_c_q,

    // Host writes
    input  logic             haz_pbuf_write_valid,
    output logic             pbuf_haz_write_ready,
    input  pbuf_write_req_t  haz_pbuf_write,
    input  logic             haz_pbuf_write_mark,
    output logic             pbuf_haz_frame_ready,
    output logic             pbuf_host_wbuf_read,
    output write_tag_t       pbuf_host_wbuf_tag,
    input  line_data_t       host_pbuf_wbuf_data,
    output logic             pbuf_host_done_valid_c_q,
    output pbuf_write_done_t pbuf_host_done_c_q,

    // Fill lines from the decoders
    input  logic           fill_pbuf_valid,
    output logic           pbuf_fill_ready,
    input  pbuf_fill_req_t fill_pbuf_line,

    // Page operations
    input  logic         haz_pbuf_op_valid,
    output logic         pbuf_haz_op_ready,
    input  pbuf_op_req_t haz_pbuf_op,

    // Victim offers
    output logic         pbuf_haz_victim_valid,
    input  logic         haz_pbuf_victim_ready,
    output pbuf_victim_t pbuf_haz_victim,

    // Eviction streams, one per compressor
    output logic              pbuf_lzc_valid[STREAMS],
    input  logic              lzc_pbuf_ready[STREAMS],
    output pbuf_stream_line_t pbuf_lzc_line [STREAMS]
);

  typedef logic [FRAME_BITS-1:0] frame_index_t;
  typedef logic [STREAM_BITS-1:0] stream_t;
  typedef logic [FREE_COUNT_WIDTH-1:0] free_count_t;

  localparam int unsigned ROW_WIDTH = LINE_INDEX_WIDTH - BANK_WIDTH;

  // Frame state
  logic         [FRAMES-1:0] tag_valid_q;
  page_t                     tag_page_q       [FRAMES];
  logic         [FRAMES-1:0] dirty_q;
  logic         [FRAMES-1:0] redirty_q;
  logic         [FRAMES-1:0] withdrawn_q;
  evict_phase_e              phase_q          [FRAMES];

  logic         [FRAMES-1:0] free_q;
  logic         [FRAMES-1:0] wipe_q;
  logic                      reserve_valid_q;
  frame_index_t              reserve_frame_q;
  free_count_t               free_count_q;
  free_count_t               clean_count_q;
  free_count_t               evicting_count_q;

  logic                      write_redirty_c;


  // Tag lookups. Host writes and page operations share the hazard table's
  // op lane, which issues one of them per cycle, so they share one lookup.
  logic                      read_hit_a;
  frame_index_t              read_frame_a;
  page_t                     lane_page_a;
  logic         [FRAMES-1:0] lane_match_a;
  logic                      lane_hit_a;
  frame_index_t              lane_frame_a;

  assign lane_page_a = haz_pbuf_write_valid ? haz_pbuf_write.page : haz_pbuf_op.page;

  always_comb begin
    read_hit_a   = 1'b0;
    read_frame_a = '0;
    lane_hit_a   = 1'b0;
    lane_frame_a = '0;
    for (int f = 0; f < FRAMES; f++) begin
      lane_match_a[f] = tag_valid_q[f] && (tag_page_q[f] == lane_page_a);
      if (tag_valid_q[f] && (tag_page_q[f] == haz_pbuf_read.page)) begin
        read_hit_a   = 1'b1;
        read_frame_a = read_frame_a | frame_index_t'(f);
      end
      if (lane_match_a[f]) begin
        lane_hit_a   = 1'b1;
        lane_frame_a = lane_frame_a | frame_index_t'(f);
      end
    end
  end


  // Bank arbitration, reads first
  logic         read_go_a;
  logic         write_go_a;
  logic         write_alloc_a;
  frame_index_t write_frame_a;
  logic         fill_go_a;
  logic         stream_go_a;
  stream_t      stream_pick_a;

  assign pbuf_haz_read_ready = 1'b1;
  assign read_go_a = haz_pbuf_read_valid;

  assign pbuf_haz_write_ready = (lane_hit_a || reserve_valid_q) && !(read_go_a && (line_bank(
      haz_pbuf_read.line
  ) == line_bank(
      haz_pbuf_write.line
  )));
  assign write_go_a = haz_pbuf_write_valid && pbuf_haz_write_ready;

  // A marked write reserves its page's frame like any write and marks it
  // for eviction, as a flush would. The hazard table sends it without
  // strobes for a poison conversion.
  logic mark_a;

  assign mark_a = write_go_a && haz_pbuf_write_mark;
  assign write_alloc_a = write_go_a && !lane_hit_a;
  assign write_frame_a = lane_hit_a ? lane_frame_a : reserve_frame_q;
  assign pbuf_fill_ready = !(read_go_a && (line_bank(
      haz_pbuf_read.line
  ) == line_bank(
      fill_pbuf_line.line
  ))) && !(write_go_a && (line_bank(
      haz_pbuf_write.line
  ) == line_bank(
      fill_pbuf_line.line
  )));
  assign fill_go_a = fill_pbuf_valid && pbuf_fill_ready;

  line_t        stream_line_a;
  page_t        stream_page_b;
  frame_index_t stream_frame_a;

  // Frame pages for the stream beats, written when a frame is allocated and
  // read beside the line RAM at stage A
  rga_ram_1r1w #(
      .DEPTH(FRAMES),
      .WIDTH($bits(page_t))
  ) page_ram (
      .clk(clk),
      .ram_read(stream_go_a),
      .ram_read_addr(stream_frame_a),
      .ram_rdata(stream_page_b),
      .ram_write(write_alloc_a),
      .ram_write_addr(reserve_frame_q),
      .ram_wdata(haz_pbuf_write.page)
  );

  // Write data from the host write buffer arrives at B
  assign pbuf_host_wbuf_read = write_go_a;
  assign pbuf_host_wbuf_tag  = haz_pbuf_write.tag;

  // Wipe writes of dropped frames
  logic [LINE_BANKS-1:0] lane_bank_busy_a;
  logic [LINE_BANKS-1:0] wipe_go_a;
  frame_index_t wipe_frame_a;
  logic [LINE_BANKS-1:0][ROW_WIDTH-1:0] wipe_row_a;
  logic wipe_busy;

  // Only lanes that go take a write port. A write held for a free frame
  // must not block the wipe of the frame it is waiting for.
  always_comb begin
    lane_bank_busy_a = '0;
    if (write_go_a) begin
      lane_bank_busy_a[line_bank(haz_pbuf_write.line)] = 1'b1;
    end
    if (fill_go_a) begin
      lane_bank_busy_a[line_bank(fill_pbuf_line.line)] = 1'b1;
    end
  end

  // Line store
  logic              stream_b_valid;
  stream_t           stream_b_stream;
  frame_index_t      stream_b_frame;
  line_t             stream_b_line;
  pbuf_stream_line_t stream_beat_b;
  logic              write_b_valid;
  frame_index_t      write_b_frame;
  line_t             write_b_line;
  logic              fill_b_valid;
  frame_index_t      fill_b_frame;
  line_t             fill_b_line;
  logic              write_c_valid;
  frame_index_t      write_c_frame;
  line_t             write_c_line;
  logic              write_c_now_full;
  logic              fill_c_valid;
  frame_index_t      fill_c_frame;
  line_t             fill_c_line;
  logic              fill_c_now_full;

  rga_pbuf_lines #(
      .FRAMES (FRAMES),
      .STREAMS(STREAMS)
  ) lines (
      .clk(clk),
      .rst_n(rst_n),
      .read_go_a(read_go_a),
      .read_req_a(haz_pbuf_read),
      .read_present_a(read_hit_a),
      .read_frame_a(read_frame_a),
      .write_go_a(write_go_a),
      .write_req_a(haz_pbuf_write),
      .write_frame_a(write_frame_a),
      .fill_go_a(fill_go_a),
      .fill_req_a(fill_pbuf_line),
      .stream_go_a(stream_go_a),
      .stream_pick_a(stream_pick_a),
      .stream_frame_a(stream_frame_a),
      .stream_page_b(stream_page_b),
      .stream_line_a(stream_line_a),
      .wipe_go_a(wipe_go_a),
      .wipe_frame_a(wipe_frame_a),
      .wipe_row_a(wipe_row_a),
      .host_pbuf_wbuf_data(host_pbuf_wbuf_data),
      .stream_b_valid(stream_b_valid),
      .stream_b_stream(stream_b_stream),
      .stream_b_frame(stream_b_frame),
      .stream_b_line(stream_b_line),
      .stream_beat_b(stream_beat_b),
      .write_b_valid(write_b_valid),
      .write_b_frame(write_b_frame),
      .write_b_line(write_b_line),
      .fill_b_valid(fill_b_valid),
      .fill_b_frame(fill_b_frame),
      .fill_b_line(fill_b_line),
      .write_c_valid(write_c_valid),
      .write_c_frame(write_c_frame),
      .write_c_line(write_c_line),
      .write_c_now_full(write_c_now_full),
      .fill_c_valid(fill_c_valid),
      .fill_c_frame(fill_c_frame),
      .fill_c_line(fill_c_line),
      .fill_c_now_full(fill_c_now_full),
      .pbuf_haz_rsp_valid_c_q(pbuf_haz_rsp_valid_c_q),
      .pbuf_haz_rsp_c_q(pbuf_haz_rsp_c_q),
      .pbuf_host_done_valid_c_q(pbuf_host_done_valid_c_q),
      .pbuf_host_done_c_q(pbuf_host_done_c_q)
  );

  // Next queued frame to stream
  logic         [FRAMES-1:0] queued;
  logic                      queue_pick_valid_q;
  frame_index_t              queue_pick_q;
  logic                      stream_start;

  always_comb begin
    for (int f = 0; f < FRAMES; f++) begin
      queued[f] = (phase_q[f] == EVICT_QUEUED);
    end
  end

  rga_pbuf_pick #(
      .FRAMES(FRAMES)
  ) queue_pick (
      .clk                 (clk),
      .rst_n               (rst_n),
      .top_pick_clear      (top_pbuf_clear),
      .frame_pick_candidate(queued),
      .frame_pick_take     (stream_start),
      .pick_frame_valid_q  (queue_pick_valid_q),
      .pick_frame_q        (queue_pick_q)
  );

  logic         stream_done_b;
  frame_index_t stream_done_frame_b;

  assign stream_done_b = stream_b_valid && (stream_b_line == line_t'(LINES_PER_PAGE - 1));
  assign stream_done_frame_b = stream_b_frame;

  // Eviction streams
  logic                  stream_redirty_c;
  logic [LINE_BANKS-1:0] stream_bank_busy_a;

  always_comb begin
    stream_bank_busy_a = lane_bank_busy_a;
    if (read_go_a) begin
      stream_bank_busy_a[line_bank(haz_pbuf_read.line)] = 1'b1;
    end
  end

  rga_pbuf_stream #(
      .FRAMES (FRAMES),
      .STREAMS(STREAMS)
  ) stream (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .top_pbuf_clear            (top_pbuf_clear),
      .pick_stream_valid         (queue_pick_valid_q),
      .pick_stream_frame         (queue_pick_q),
      .stream_pick_take          (stream_start),
      .lane_stream_bank_busy_a   (stream_bank_busy_a),
      .lines_stream_write_b_valid(write_b_valid),
      .lines_stream_write_b_frame(write_b_frame),
      .lines_stream_write_b_line (write_b_line),
      .lines_stream_fill_b_valid (fill_b_valid),
      .lines_stream_fill_b_frame (fill_b_frame),
      .lines_stream_fill_b_line  (fill_b_line),
      .lines_stream_write_c_valid(write_c_valid),
      .lines_stream_write_c_frame(write_c_frame),
      .lines_stream_write_c_line (write_c_line),
      .lines_stream_fill_c_valid (fill_c_valid),
      .lines_stream_fill_c_frame (fill_c_frame),
      .lines_stream_fill_c_line  (fill_c_line),
      .stream_lines_go_a         (stream_go_a),
      .stream_lines_pick_a       (stream_pick_a),
      .stream_lines_frame_a      (stream_frame_a),
      .stream_lines_line_a       (stream_line_a),
      .lines_stream_valid_b      (stream_b_valid),
      .lines_stream_pick_b       (stream_b_stream),
      .lines_stream_beat_b       (stream_beat_b),
      .stream_frame_redirty_c    (stream_redirty_c),
      .pbuf_lzc_valid            (pbuf_lzc_valid),
      .lzc_pbuf_ready            (lzc_pbuf_ready),
      .pbuf_lzc_line             (pbuf_lzc_line)
  );

  // Re-dirty: the stream of this frame has already read the line, or has finished
  assign write_redirty_c = write_c_valid &&
      ((phase_q[write_c_frame] == EVICT_ENCODE) || stream_redirty_c);

  // Page operations
  logic                      op_go_a;
  logic                      op_busy_a;
  frame_index_t              op_frame_a;
  logic                      commit_a;
  logic                      withdraw_a;
  logic                      fill_done_a;
  logic                      op_drop_a;
  logic                      op_page_dirty_a;
  logic                      op_page_idle_a;
  logic                      commit_redirty_a;
  logic         [FRAMES-1:0] frame_idle;

  assign op_frame_a = (haz_pbuf_op.op == PBUF_OP_DROP || haz_pbuf_op.op == PBUF_OP_DROP_CLEAN) ?
      lane_frame_a : haz_pbuf_op.frame[FRAME_BITS-1:0];

  // A drop waits until no merge of its frame is left in the pipeline
  assign op_busy_a = (write_b_valid && (write_b_frame == op_frame_a)) ||
      (write_c_valid && (write_c_frame == op_frame_a)) ||
      (fill_b_valid && (fill_b_frame == op_frame_a)) ||
      (fill_c_valid && (fill_c_frame == op_frame_a));
  assign pbuf_haz_op_ready = !((haz_pbuf_op.op == PBUF_OP_DROP ||
                                haz_pbuf_op.op == PBUF_OP_DROP_CLEAN) && lane_hit_a && op_busy_a);
  assign op_go_a = haz_pbuf_op_valid && pbuf_haz_op_ready;

  assign commit_a = op_go_a && (haz_pbuf_op.op == PBUF_OP_COMMIT);
  assign withdraw_a = op_go_a && (haz_pbuf_op.op == PBUF_OP_WITHDRAW);
  assign fill_done_a = op_go_a && (haz_pbuf_op.op == PBUF_OP_FILL_DONE);
  // Drops read the frame state through the tag match vector rather than the
  // encoded frame, which keeps the frame counters short behind the op port
  always_comb begin
    for (int f = 0; f < FRAMES; f++) begin
      frame_idle[f] = (phase_q[f] == EVICT_NONE);
    end
  end

  assign op_page_dirty_a = |(lane_match_a & dirty_q);
  assign op_page_idle_a = |(lane_match_a & frame_idle);
  assign op_drop_a = op_go_a && lane_hit_a &&
      ((haz_pbuf_op.op == PBUF_OP_DROP) ||
       ((haz_pbuf_op.op == PBUF_OP_DROP_CLEAN) && !op_page_dirty_a && op_page_idle_a));

  // Writes still in flight after a finished stream re-dirty the frame they merge into
  assign commit_redirty_a = redirty_q[op_frame_a] ||
      (write_b_valid && (write_b_frame == op_frame_a)) ||
      (write_c_valid && (write_c_frame == op_frame_a));

  // Victim offers
  logic                      drop_wanted_q;
  logic                      evict_wanted_q;
  logic         [FRAMES-1:0] drop_ok;
  logic                      offer_scan;
  frame_index_t              drop_frame;
  logic                      sweep_flush;
  logic         [FRAMES-1:0] sweep_evict_mask;
  logic                      scan_offer_valid;
  frame_index_t              scan_offer_frame;
  logic                      victim_drop_go;
  logic                      victim_evict_go;
  frame_index_t              victim_frame;

  rga_pbuf_offer #(
      .FRAMES(FRAMES)
  ) offer (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .top_pbuf_clear           (top_pbuf_clear),
      .frame_offer_valid        (tag_valid_q),
      .frame_offer_dirty        (dirty_q),
      .frame_offer_withdrawn    (withdrawn_q),
      .frame_offer_idle         (frame_idle),
      .cmd_offer_evict_mask     (sweep_evict_mask),
      .lane_offer_write_a       (write_go_a),
      .lane_offer_write_frame_a (write_frame_a),
      .lane_offer_alloc_a       (write_alloc_a),
      .lane_offer_alloc_frame_a (reserve_frame_q),
      .lane_offer_alloc_page_a  (haz_pbuf_write.page),
      .lines_offer_write_full_c (write_c_valid && write_c_now_full),
      .lines_offer_write_frame_c(write_c_frame),
      .lines_offer_fill_full_c  (fill_c_valid && fill_c_now_full),
      .lines_offer_fill_frame_c (fill_c_frame),
      .free_offer_drop_wanted_q (drop_wanted_q),
      .free_offer_evict_wanted_q(evict_wanted_q),
      .cmd_offer_scan_valid     (scan_offer_valid),
      .cmd_offer_scan_frame     (scan_offer_frame),
      .pbuf_haz_victim_valid    (pbuf_haz_victim_valid),
      .haz_pbuf_victim_ready    (haz_pbuf_victim_ready),
      .pbuf_haz_victim          (pbuf_haz_victim),
      .offer_frame_drop_ok      (drop_ok),
      .offer_frame_drop_go      (victim_drop_go),
      .offer_frame_evict_go     (victim_evict_go),
      .offer_frame_scan         (offer_scan),
      .offer_frame_index        (victim_frame)
  );

  assign drop_frame = victim_frame;

  // Frame counters
  logic        drop_same;
  free_count_t drops;
  free_count_t clean_up;
  free_count_t clean_down;
  logic        write_to_clean;
  logic        commit_clean;

  assign drop_same = victim_drop_go && op_drop_a && (drop_frame == op_frame_a);
  assign drops = free_count_t'(victim_drop_go) + free_count_t'(op_drop_a && !drop_same);
  assign write_to_clean = write_go_a && |(lane_match_a & ~dirty_q);
  assign commit_clean = commit_a && !commit_redirty_a &&
      !(write_go_a && (write_frame_a == op_frame_a));
  assign clean_up = free_count_t'(commit_clean);
  assign clean_down = free_count_t'(write_to_clean) + free_count_t'(victim_drop_go) +
      free_count_t'(op_drop_a && !drop_same && !op_page_dirty_a);

  assign pbuf_csr_free_frames = FREE_LOW_WIDTH'(free_count_q);

  // Flush and invalidate
  logic [FRAMES-1:0] frame_dropped;

  always_comb begin
    for (int f = 0; f < FRAMES; f++) begin
      frame_dropped[f] = (victim_drop_go && (drop_frame == frame_index_t'(f))) ||
          (op_drop_a && lane_match_a[f]);
    end
  end

  // Free frames and the wipe
  logic         spare_valid_q;
  frame_index_t spare_frame_q;

  rga_pbuf_free #(
      .FRAMES(FRAMES)
  ) free (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .top_pbuf_clear            (top_pbuf_clear),
      .frame_free_dropped        (frame_dropped),
      .frame_free_drops          (drops),
      .lane_free_alloc_a         (write_alloc_a),
      .free_lane_reserve_valid_q (reserve_valid_q),
      .free_lane_reserve_frame_q (reserve_frame_q),
      .free_lane_spare_valid_q   (spare_valid_q),
      .free_lane_count_q         (free_count_q),
      .csr_pbuf_free_low         (csr_pbuf_free_low),
      .cmd_free_flush            (sweep_flush),
      .frame_free_clean_up       (clean_up),
      .frame_free_clean_down     (clean_down),
      .frame_free_evict_start    (victim_evict_go),
      .frame_free_evict_end      (commit_a || withdraw_a),
      .free_victim_drop_wanted_q (drop_wanted_q),
      .free_victim_evict_wanted_q(evict_wanted_q),
      .clean_count_q             (clean_count_q),
      .evicting_count_q          (evicting_count_q),
      .lane_free_bank_busy_a     (lane_bank_busy_a),
      .free_lines_wipe_go_a      (wipe_go_a),
      .free_lines_wipe_frame_a   (wipe_frame_a),
      .free_lines_wipe_row_a     (wipe_row_a),
      .free_q                    (free_q),
      .wipe_q                    (wipe_q),
      .wipe_busy                 (wipe_busy),
      .spare_frame_q             (spare_frame_q)
  );

  rga_pbuf_cmd #(
      .FRAMES(FRAMES)
  ) command (
      .clk(clk),
      .rst_n(rst_n),
      .top_pbuf_clear(top_pbuf_clear),
      .cmd_pbuf_flush_start(cmd_pbuf_flush_start),
      .cmd_pbuf_invalidate_start(cmd_pbuf_invalidate_start),
      .pbuf_cmd_flush_busy(pbuf_cmd_flush_busy),
      .pbuf_cmd_invalidate_busy(pbuf_cmd_invalidate_busy),
      .cmd_top_marked(pbuf_top_marked),
      .frame_cmd_dirty(tag_valid_q & dirty_q),
      .frame_cmd_drop_ok(drop_ok),
      .frame_cmd_evict_start(victim_evict_go),
      .frame_cmd_evict_frame(victim_frame),
      .frame_cmd_commit(commit_a),
      .frame_cmd_commit_frame(op_frame_a),
      .frame_cmd_commit_clean(commit_clean),
      .frame_cmd_withdraw(withdraw_a),
      .frame_cmd_withdraw_frame(op_frame_a),
      .frame_cmd_dropped(frame_dropped),
      .frame_cmd_mark(mark_a),
      .frame_cmd_mark_frame(write_frame_a),
      .cmd_sweep_flush(sweep_flush),
      .cmd_sweep_evict_mask(sweep_evict_mask),
      .cmd_offer_valid(scan_offer_valid),
      .cmd_offer_frame(scan_offer_frame),
      .offer_cmd_taken          (victim_drop_go && offer_scan && scan_offer_valid &&
                                 (scan_offer_frame == victim_frame))
  );

  // Frame credit for a write placed now and presented next cycle. The
  // reserved frame is still there next cycle when the write at A cannot
  // take it, or when the spare refills it, so the credit needs no tag
  // compare.
  assign pbuf_haz_frame_ready = !top_pbuf_clear && reserve_valid_q &&
      (spare_valid_q || !haz_pbuf_write_valid);

  // Per-frame state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid_q <= '0;
      dirty_q     <= '0;
      redirty_q   <= '0;
      withdrawn_q <= '0;
      for (int f = 0; f < FRAMES; f++) begin
        tag_page_q[f] <= '0;
        phase_q[f]    <= EVICT_NONE;
      end
    end else if (top_pbuf_clear) begin
      tag_valid_q <= '0;
      dirty_q     <= '0;
      redirty_q   <= '0;
      withdrawn_q <= '0;
      for (int f = 0; f < FRAMES; f++) begin
        phase_q[f] <= EVICT_NONE;
      end
    end else begin
      // A flush gives every dirty frame another attempt at a slab
      if (alloc_pbuf_retry || cmd_pbuf_flush_start) begin
        withdrawn_q <= '0;
      end
      for (int f = 0; f < FRAMES; f++) begin
        // Merges at C
        if (write_c_valid && (write_c_frame == frame_index_t'(f))) begin
          if (write_redirty_c && (phase_q[f] != EVICT_NONE) &&
              !((commit_a || withdraw_a) && (op_frame_a == frame_index_t'(f)))) begin
            redirty_q[f] <= 1'b1;
          end
        end

        // Host write placed at A
        if (write_go_a && (write_frame_a == frame_index_t'(f))) begin
          dirty_q[f] <= 1'b1;
        end
        if (write_alloc_a && (reserve_frame_q == frame_index_t'(f))) begin
          tag_valid_q[f] <= 1'b1;
          tag_page_q[f]  <= haz_pbuf_write.page;
          redirty_q[f]   <= 1'b0;
          withdrawn_q[f] <= 1'b0;
          phase_q[f]     <= EVICT_NONE;
        end

        // A marked frame gets another attempt at a slab
        if (mark_a && (write_frame_a == frame_index_t'(f))) begin
          withdrawn_q[f] <= 1'b0;
        end

        // Eviction start and stream progress
        if (victim_evict_go && (victim_frame == frame_index_t'(f))) begin
          phase_q[f] <= pbuf_haz_victim.full ? EVICT_QUEUED : EVICT_FILL;
        end
        if (fill_done_a && (op_frame_a == frame_index_t'(f))) begin
          phase_q[f] <= EVICT_QUEUED;
        end
        if (stream_start && (queue_pick_q == frame_index_t'(f))) begin
          phase_q[f] <= EVICT_STREAM;
        end
        if (stream_done_b && (stream_done_frame_b == frame_index_t'(f))) begin
          phase_q[f] <= EVICT_ENCODE;
        end

        // Commit and withdraw
        if (commit_a && (op_frame_a == frame_index_t'(f))) begin
          phase_q[f]   <= EVICT_NONE;
          redirty_q[f] <= 1'b0;
          dirty_q[f]   <= commit_redirty_a || (write_go_a && (write_frame_a == frame_index_t'(f)));
        end
        if (withdraw_a && (op_frame_a == frame_index_t'(f))) begin
          phase_q[f]     <= EVICT_NONE;
          redirty_q[f]   <= 1'b0;
          withdrawn_q[f] <= 1'b1;
        end

        // Drops
        if ((victim_drop_go && (drop_frame == frame_index_t'(f))) ||
            (op_drop_a && lane_match_a[f])) begin
          tag_valid_q[f] <= 1'b0;
          dirty_q[f]     <= 1'b0;
          redirty_q[f]   <= 1'b0;
          withdrawn_q[f] <= 1'b0;
        end
      end
    end
  end

endmodule
