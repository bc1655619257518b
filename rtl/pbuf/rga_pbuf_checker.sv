// Page-buffer assertions, bound into rga_pbuf
module rga_pbuf_checker
  import rga_pkg::*;
  import rga_pbuf_pkg::*;
#(
    parameter int unsigned FRAMES = 16,
    parameter int unsigned STREAMS = 1,
    parameter int unsigned FRAME_BITS = 4,
    parameter int unsigned FREE_COUNT_WIDTH = 5
) (
    input logic clk,
    input logic rst_n,

    input logic                                     haz_pbuf_read_valid,
    input logic                                     pbuf_haz_read_ready,
    input pbuf_read_req_t                           haz_pbuf_read,
    input logic                                     pbuf_haz_rsp_valid_c_q,
    input logic                                     haz_pbuf_write_valid,
    input logic                                     pbuf_haz_write_ready,
    input logic                                     pbuf_haz_frame_ready,
    input logic                                     top_pbuf_clear,
    input logic                                     pbuf_host_done_valid_c_q,
    input logic                                     fill_pbuf_valid,
    input logic                                     pbuf_fill_ready,
    input pbuf_fill_req_t                           fill_pbuf_line,
    input logic                                     pbuf_lzc_valid          [STREAMS],
    input logic                                     lzc_pbuf_ready          [STREAMS],
    input pbuf_stream_line_t                        pbuf_lzc_line           [STREAMS],
    input logic                                     pbuf_haz_victim_valid,
    input logic                                     haz_pbuf_victim_ready,
    input pbuf_victim_t                             pbuf_haz_victim,
    input logic                                     read_go_a,
    input logic                                     write_go_a,
    input logic                                     fill_go_a,
    input logic                                     stream_go_a,
    input line_t                                    stream_line_a,
    input pbuf_write_req_t                          haz_pbuf_write,
    input logic              [      FRAME_BITS-1:0] write_frame_a,
    input logic                                     write_alloc_a,
    input logic                                     commit_a,
    input logic                                     withdraw_a,
    input logic                                     fill_done_a,
    input logic                                     op_drop_a,
    input logic                                     op_go_a,
    input logic                                     haz_pbuf_op_valid,
    input pbuf_op_req_t                             haz_pbuf_op,
    input logic              [      FRAME_BITS-1:0] op_frame_a,
    input logic                                     victim_drop_go,
    input logic                                     victim_evict_go,
    input logic              [      FRAME_BITS-1:0] victim_frame,
    input logic              [          FRAMES-1:0] tag_valid_q,
    input page_t                                    tag_page_q              [ FRAMES],
    input evict_phase_e                             phase_q                 [ FRAMES],
    input logic              [          FRAMES-1:0] free_q,
    input logic              [          FRAMES-1:0] wipe_q,
    input logic                                     wipe_busy,
    input logic                                     reserve_valid_q,
    input logic              [      FRAME_BITS-1:0] reserve_frame_q,
    input logic                                     spare_valid_q,
    input logic              [      FRAME_BITS-1:0] spare_frame_q,
    input logic                                     queue_pick_valid_q,
    input logic              [      FRAME_BITS-1:0] queue_pick_q,
    input logic              [FREE_COUNT_WIDTH-1:0] free_count_q,
    input logic              [          FRAMES-1:0] dirty_q,
    input logic              [FREE_COUNT_WIDTH-1:0] clean_count_q,
    input logic              [FREE_COUNT_WIDTH-1:0] evicting_count_q,
    input logic                                     write_b_valid,
    input logic              [      FRAME_BITS-1:0] write_b_frame,
    input line_t                                    write_b_line,
    input logic                                     stream_b_valid,
    input logic              [      FRAME_BITS-1:0] stream_b_frame,
    input line_t                                    stream_b_line,
    input logic                                     stream_start
);

  // Writes and page operations share one tag lookup
  assert property (@(posedge clk) disable iff (!rst_n) !(haz_pbuf_write_valid && haz_pbuf_op_valid));

  function automatic int evicting_frames();
    int count;
    count = 0;
    for (int f = 0; f < FRAMES; f++) begin
      if (phase_q[f] != EVICT_NONE) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic int tag_matches(input page_t page);
    int count;
    count = 0;
    for (int f = 0; f < FRAMES; f++) begin
      if (tag_valid_q[f] && (tag_page_q[f] == page)) begin
        count++;
      end
    end
    return count;
  endfunction

  // Reads are never refused
  a_read_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pbuf_haz_read_ready);

  // Every read gets its result, and every write its completion, two cycles later
  a_read_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      haz_pbuf_read_valid |-> ##2 pbuf_haz_rsp_valid_c_q);
  a_read_result_only :
  assert property (@(posedge clk) disable iff (!rst_n) pbuf_haz_rsp_valid_c_q |-> $past(
      haz_pbuf_read_valid, 2
  ));
  a_write_done :
  assert property (@(posedge clk) disable iff (!rst_n) write_go_a |-> ##2 pbuf_host_done_valid_c_q);
  a_write_done_only :
  assert property (@(posedge clk) disable iff (!rst_n) pbuf_host_done_valid_c_q |-> $past(
      write_go_a, 2
  ));

  // One RAM access per bank per cycle
  a_bank_write_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      (read_go_a && write_go_a) |-> (haz_pbuf_read.line[2:0] != haz_pbuf_write.line[2:0]));
  a_bank_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_go_a |-> !(read_go_a && (haz_pbuf_read.line[2:0] == fill_pbuf_line.line[2:0])) &&
                    !(write_go_a && (haz_pbuf_write.line[2:0] == fill_pbuf_line.line[2:0])));
  a_bank_stream :
  assert property (@(posedge clk) disable iff (!rst_n)
      stream_go_a |-> !(read_go_a && (haz_pbuf_read.line[2:0] == stream_line_a[2:0])) &&
                      !(write_go_a && (haz_pbuf_write.line[2:0] == stream_line_a[2:0])) &&
                      !(fill_go_a && (fill_pbuf_line.line[2:0] == stream_line_a[2:0])));

  // Tags name each page at most once
  a_tag_unique_read :
  assert property (@(posedge clk) disable iff (!rst_n) haz_pbuf_read_valid |-> (tag_matches(
      haz_pbuf_read.page
  ) <= 1));
  a_tag_unique_write :
  assert property (@(posedge clk) disable iff (!rst_n) haz_pbuf_write_valid |-> (tag_matches(
      haz_pbuf_write.page
  ) <= 1));
  a_alloc_new_page :
  assert property (@(posedge clk) disable iff (!rst_n) write_alloc_a |-> (tag_matches(
      haz_pbuf_write.page
  ) == 0));

  // A frame credit given in one cycle holds for the write presented in the next
  a_frame_credit :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      pbuf_haz_frame_ready
  ) |-> reserve_valid_q);

  // Free frames, counting those still being wiped
  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(free_count_q) == $countones(
      free_q
  ) + $countones(
      wipe_q
  ) + int'(wipe_busy) + int'(reserve_valid_q));
  a_wipe_apart :
  assert property (@(posedge clk) disable iff (!rst_n) (wipe_q & (free_q | tag_valid_q)) == '0);
  a_reserve_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      reserve_valid_q |-> !tag_valid_q[reserve_frame_q] && !free_q[reserve_frame_q]);
  a_spare_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      spare_valid_q |-> free_q[spare_frame_q] && !(reserve_valid_q && (reserve_frame_q == spare_frame_q)));
  a_queue_pick :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_pick_valid_q |-> (phase_q[queue_pick_q] == EVICT_QUEUED));
  a_clean_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(clean_count_q) == $countones(
      tag_valid_q & ~dirty_q
  ));
  a_evicting_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(evicting_count_q) == evicting_frames());
  a_free_untagged :
  assert property (@(posedge clk) disable iff (!rst_n) (free_q & tag_valid_q) == '0);

  // Eviction phases
  for (genvar f = 0; f < FRAMES; f++) begin : g_frame
    a_evicting_resident :
    assert property (@(posedge clk) disable iff (!rst_n)
        (phase_q[f] != EVICT_NONE) |-> tag_valid_q[f] && dirty_q[f]);
  end

  a_commit_after_stream :
  assert property (@(posedge clk) disable iff (!rst_n)
      (commit_a || withdraw_a) |-> (phase_q[op_frame_a] == EVICT_ENCODE));
  a_fill_done_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_done_a |-> (phase_q[op_frame_a] == EVICT_FILL));
  a_fill_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_go_a |-> (phase_q[fill_pbuf_line.frame[FRAME_BITS-1:0]] == EVICT_FILL));
  a_drop_not_evicting :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_drop_a |-> (phase_q[op_frame_a] == EVICT_NONE));

  // Requests the hazard table must keep apart
  a_write_not_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_go_a |-> !((victim_drop_go && (victim_frame == write_frame_a)) ||
                       (op_drop_a && (op_frame_a == write_frame_a))));
  a_evict_not_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      (victim_evict_go && op_drop_a) |-> (victim_frame != op_frame_a));

  // Stream handshakes
  for (genvar s = 0; s < STREAMS; s++) begin : g_stream
    // Hold check against a registered copy, because $stable of an array element is not handled
    pbuf_stream_line_t stream_line_q;
    logic              stream_held_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stream_held_q <= 1'b0;
        stream_line_q <= '0;
      end else begin
        stream_held_q <= pbuf_lzc_valid[s] && !lzc_pbuf_ready[s];
        stream_line_q <= pbuf_lzc_line[s];
      end
    end

    a_stream_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        stream_held_q |-> (pbuf_lzc_valid[s] && (pbuf_lzc_line[s] == stream_line_q)));
  end

  // Re-dirty, worked out from the stream's own line reads. A write merging
  // at B in or after the cycle its line is at B of the stream was not seen
  // by the stream, so the frame must stay dirty through the commit. The
  // stream's line count and FIFO timing play no part here.
  logic [LINES_PER_PAGE-1:0] streamed_q[FRAMES];
  logic [FRAMES-1:0] late_write_q;
  logic late_write_b;
  logic late_commit_q;
  logic [FRAME_BITS-1:0] late_commit_frame_q;

  assign late_write_b = write_b_valid && (streamed_q[write_b_frame][write_b_line] ||
      (stream_b_valid && (stream_b_frame == write_b_frame) && (stream_b_line == write_b_line)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int f = 0; f < FRAMES; f++) begin
        streamed_q[f] <= '0;
      end
      late_write_q <= '0;
      late_commit_q <= 1'b0;
      late_commit_frame_q <= '0;
    end else begin
      for (int f = 0; f < FRAMES; f++) begin
        if (stream_b_valid && (stream_b_frame == FRAME_BITS'(f))) begin
          streamed_q[f][stream_b_line] <= 1'b1;
        end
        if (late_write_b && (write_b_frame == FRAME_BITS'(f))) begin
          late_write_q[f] <= 1'b1;
        end
        if (stream_start && (queue_pick_q == FRAME_BITS'(f))) begin
          streamed_q[f]   <= '0;
          late_write_q[f] <= 1'b0;
        end
      end
      late_commit_q <= commit_a && (late_write_q[op_frame_a] ||
                                    (late_write_b && (write_b_frame == op_frame_a)));
      late_commit_frame_q <= op_frame_a;
    end
  end

  a_late_write_keeps_dirty :
  assert property (@(posedge clk) disable iff (!rst_n) late_commit_q |-> dirty_q[late_commit_frame_q]);

  // Victim offers name a resident frame
  a_victim_resident :
  assert property (@(posedge clk) disable iff (!rst_n)
      pbuf_haz_victim_valid |-> tag_valid_q[victim_frame] &&
                                (tag_page_q[victim_frame] == pbuf_haz_victim.page) &&
                                (phase_q[victim_frame] == EVICT_NONE));

  // Cover points
  c_redirty_commit :
  cover property (@(posedge clk) disable iff (!rst_n) commit_a);
  c_all_lanes :
  cover property (@(posedge clk) disable iff (!rst_n)
      read_go_a && write_go_a && fill_go_a && stream_go_a);
  c_op_drop :
  cover property (@(posedge clk) disable iff (!rst_n) op_go_a && op_drop_a);
  c_late_write_commit :
  cover property (@(posedge clk) disable iff (!rst_n) late_commit_q);

endmodule
