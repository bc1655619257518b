// LZ4 decoder, one block per job at 32 output bytes per cycle
//
// Compressed bytes go into a stream buffer, a marker walks the token chain one
// 64-byte window per cycle, and a parser turns the marked tokens into sequences
// four per cycle. An executor emits each cycle up to 32 bytes from at most four
// sequences, copying matches from four recent lines in flops or from a 4 KB
// banked history RAM. Lines are kept until the CRC segments they depend on have
// passed, so the decode itself never waits for a verdict. While no job is
// active every stage is held clear.
module rga_lzd
  import rga_lzd_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  disp_lzd_job_valid,
    output logic                  lzd_disp_job_ready,
    input  lzd_job_t              disp_lzd_job,
    input  logic                  integ_lzd_beat_valid,
    output logic                  lzd_integ_beat_ready,
    input  rga_pkg::dec_beat_t    integ_lzd_beat,
    input  logic                  integ_lzd_verdict_valid,
    input  rga_pkg::seg_verdict_t integ_lzd_verdict,
    output logic                  lzd_host_line_valid,
    input  logic                  host_lzd_line_ready,
    output rga_pkg::dec_line_t    lzd_host_line,
    output logic                  lzd_pbuf_fill_valid,
    input  logic                  pbuf_lzd_fill_ready,
    output lzd_fill_line_t        lzd_pbuf_fill
);

  // Job control
  logic job_active;
  lzd_job_t job;
  logic job_clear;
  logic chunk_last_seen;
  seg_t last_seg;
  logic [SEGMENTS-1:0] verdicts_needed;
  logic [SEGMENTS-1:0] verdict_seen;
  logic job_stop;
  logic out_done;
  logic job_done;
  logic beat_accept;
  logic stream_write;
  logic stream_room;

  pos_t stream_write_pos;
  pos_t release_pos;
  logic job_judged;

  // Restart control
  logic restart_beat;
  logic restart_request;
  logic restart_hold;
  logic restart_sched_hold;
  logic restart_taken;
  logic restart_clear;
  seg_t restart_seg;
  logic restart_load;
  lzd_rewind_t restart_rewind;
  pos_t restart_release_pos;
  logic [6:0] restart_lines_complete;
  logic restart_restore_read;
  logic [RECENT_LINES-1:0][HISTORY_ROW_WIDTH-1:0] restart_restore_row;
  logic restart_restore_write;
  logic [RECENT_LINES-1:0] restart_restore_enable;
  logic [RECENT_LINES-1:0][HISTORY_ROW_WIDTH-1:0] restart_restore_line;
  logic [6:0] out_lines_complete;
  lzd_seq_span_t [SLOTS-1:0] parse_restart_span_f;
  logic [SEGMENTS-1:0] stream_seg_end_valid;
  pos_t [SEGMENTS-1:0] stream_seg_end_pos;

  assign job_clear = !job_active;
  assign lzd_disp_job_ready = !job_active;
  assign verdicts_needed = SEGMENTS'((1 << (int'(last_seg) + 1)) - 1);
  assign job_judged = chunk_last_seen && ((verdict_seen & verdicts_needed) == verdicts_needed);
  assign job_done = job_active && out_done && job_judged;

  // Input: stored while decoding, dropped once the decode has stopped. A
  // restart beat waits until the decoder has been rewound.
  assign restart_beat = integ_lzd_beat.restart && !restart_taken;
  assign restart_request = job_active && integ_lzd_beat_valid && restart_beat;
  assign stream_room = (stream_write_pos - release_pos) <= pos_t'(STREAM_BYTES - BEAT_BYTES);
  assign lzd_integ_beat_ready = job_active && !restart_hold && !restart_beat &&
      (!chunk_last_seen || restart_taken) && (job_stop || stream_room);
  assign beat_accept = integ_lzd_beat_valid && lzd_integ_beat_ready;
  assign stream_write = beat_accept && !job_stop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_active <= 1'b0;
      chunk_last_seen <= 1'b0;
      last_seg <= '0;
    end else begin
      if (disp_lzd_job_valid && lzd_disp_job_ready) begin
        job_active <= 1'b1;
        chunk_last_seen <= 1'b0;
        last_seg <= '0;
      end else if (job_done) begin
        job_active <= 1'b0;
      end
      if (restart_clear) begin
        chunk_last_seen <= 1'b0;
      end else if (beat_accept && integ_lzd_beat.chunk_last) begin
        chunk_last_seen <= 1'b1;
        last_seg <= integ_lzd_beat.seg;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (disp_lzd_job_valid && lzd_disp_job_ready) begin
      job <= disp_lzd_job;
    end
  end

  // Stream buffer
  byte_t [STREAM_BYTES-1:0] stream_data;
  lzd_head_t [WINDOW_BYTES-1:0] stream_mark_head;
  lzd_head_t [BLOCK_BYTES-1:0] stream_pick_head;
  lzd_class_t [BLOCK_BYTES-1:0] stream_pick_class;
  logic [WINDOW_SLOT_WIDTH-1:0] mark_stream_slot;
  logic [WINDOW_SLOT_WIDTH-1:0] pick_stream_slot;
  logic sched_stream_read;
  logic [SLOTS-1:0][STREAM_INDEX_WIDTH-1:0] sched_stream_read_start;
  byte_t [SLOTS-1:0][WINDOW_BYTES-1:0] stream_lanes_window;
  logic parse_stream_read;
  logic [SLOTS-1:0][STREAM_INDEX_WIDTH-1:0] parse_stream_read_start;
  byte_t [SLOTS-1:0][WINDOW_BYTES-1:0] stream_fetch_window;
  logic stream_total_known;
  pos_t stream_total_pos;

  rga_lzd_stream stream (
      .clk(clk),
      .rst_n(rst_n),
      .job_stream_clear(job_clear),
      .in_stream_write(stream_write),
      .in_stream_data(integ_lzd_beat.data),
      .in_stream_count(integ_lzd_beat.count),
      .in_stream_seg(integ_lzd_beat.seg),
      .in_stream_seg_last(integ_lzd_beat.seg_last),
      .in_stream_chunk_last(integ_lzd_beat.chunk_last),
      .restart_stream_load(restart_load),
      .restart_stream_seg(restart_seg),
      .mark_stream_slot(mark_stream_slot),
      .pick_stream_slot(pick_stream_slot),
      .sched_stream_read(sched_stream_read),
      .sched_stream_read_start(sched_stream_read_start),
      .stream_lanes_window(stream_lanes_window),
      .parse_stream_read(parse_stream_read),
      .parse_stream_read_start(parse_stream_read_start),
      .stream_fetch_window(stream_fetch_window),
      .stream_data(stream_data),
      .stream_mark_head(stream_mark_head),
      .stream_pick_head(stream_pick_head),
      .stream_pick_class(stream_pick_class),
      .stream_write_pos(stream_write_pos),
      .stream_total_known(stream_total_known),
      .stream_total_pos(stream_total_pos),
      .stream_seg_end_valid(stream_seg_end_valid),
      .stream_seg_end_pos(stream_seg_end_pos)
  );

  // Token marks and picks
  logic [WINDOWS-1:0][WINDOW_BYTES-1:0] mark_pick_marks_mk;
  pos_t mark_pick_limit_mk;
  window_t pick_mark_window;
  logic parse_mark_flush;
  logic mark_flush;
  logic parse_mark_resume;
  pos_t parse_mark_resume_pos;
  slot_count_t parse_pick_take;
  logic parse_pick_enable;
  slot_count_t pick_parse_take;
  lzd_pick_t [SLOTS-1:0] pick_parse_token;
  logic pick_parse_waiting;
  pos_t pick_parse_cursor;

  // A restart stops the token walk until the parser names where it resumes
  assign mark_flush = parse_mark_flush || restart_load;

  rga_lzd_mark mark (
      .clk(clk),
      .rst_n(rst_n),
      .job_mark_clear(job_clear),
      .stream_mark_head(stream_mark_head),
      .stream_write_pos(stream_write_pos),
      .stream_total_known(stream_total_known),
      .stream_total_pos(stream_total_pos),
      .pick_mark_window(pick_mark_window),
      .parse_mark_flush(mark_flush),
      .parse_mark_resume(parse_mark_resume),
      .parse_mark_resume_pos(parse_mark_resume_pos),
      .mark_stream_slot(mark_stream_slot),
      .mark_pick_marks_mk(mark_pick_marks_mk),
      .mark_pick_limit_mk(mark_pick_limit_mk)
  );

  rga_lzd_pick pick (
      .clk(clk),
      .rst_n(rst_n),
      .job_pick_clear(job_clear),
      .stream_pick_head(stream_pick_head),
      .stream_pick_class(stream_pick_class),
      .mark_pick_marks_mk(mark_pick_marks_mk),
      .mark_pick_limit_mk(mark_pick_limit_mk),
      .parse_mark_flush(mark_flush),
      .parse_mark_resume(parse_mark_resume),
      .parse_mark_resume_pos(parse_mark_resume_pos),
      .parse_pick_enable(parse_pick_enable),
      .pick_mark_window(pick_mark_window),
      .pick_stream_slot(pick_stream_slot),
      .pick_parse_take(pick_parse_take),
      .pick_parse_token(pick_parse_token),
      .pick_parse_waiting(pick_parse_waiting),
      .pick_parse_cursor(pick_parse_cursor)
  );

  // Parser and sequence queue
  logic [SEQ_COUNT_WIDTH-1:0] queue_count;
  logic [SLOTS-1:0] parse_queue_push_f;
  lzd_seq_t [SLOTS-1:0] parse_queue_entry_f;
  logic parse_queue_close_f;
  lzd_close_t parse_queue_close_data_f;
  slot_count_t sched_queue_pop;
  lzd_seq_t [SLOTS-1:0] queue_sched_head;

  rga_lzd_parse parse (
      .clk(clk),
      .rst_n(rst_n),
      .job_parse_clear(job_clear),
      .job_parse_stop(job_stop),
      .job_parse_chunk_len(job.chunk_len),
      .stream_data(stream_data),
      .stream_fetch_window(stream_fetch_window),
      .stream_write_pos(stream_write_pos),
      .stream_total_known(stream_total_known),
      .stream_total_pos(stream_total_pos),
      .stream_seg_end_valid(stream_seg_end_valid),
      .stream_seg_end_pos(stream_seg_end_pos),
      .pick_parse_token(pick_parse_token),
      .pick_parse_waiting(pick_parse_waiting),
      .pick_parse_cursor(pick_parse_cursor),
      .parse_stream_read(parse_stream_read),
      .parse_stream_read_start(parse_stream_read_start),
      .parse_pick_take(parse_pick_take),
      .parse_pick_enable(parse_pick_enable),
      .parse_mark_flush(parse_mark_flush),
      .parse_mark_resume(parse_mark_resume),
      .parse_mark_resume_pos(parse_mark_resume_pos),
      .queue_parse_count(queue_count),
      .parse_queue_push_f(parse_queue_push_f),
      .parse_queue_entry_f(parse_queue_entry_f),
      .parse_queue_close_f(parse_queue_close_f),
      .parse_queue_close_data_f(parse_queue_close_data_f),
      .restart_parse_load(restart_load),
      .restart_parse_rewind(restart_rewind),
      .parse_restart_span_f(parse_restart_span_f)
  );

  // Open entry of a restart inside a literal run
  lzd_seq_t restart_entry;

  always_comb begin
    restart_entry = '0;
    restart_entry.open = 1'b1;
    restart_entry.literal_pos = restart_rewind.resume_pos;
    restart_entry.literal_len = restart_rewind.open_len;
    restart_entry.total_len = restart_rewind.open_len;
  end

  rga_lzd_seq_queue seq_queue (
      .clk(clk),
      .rst_n(rst_n),
      .job_queue_clear(job_clear),
      .parse_queue_push_f(parse_queue_push_f),
      .parse_queue_entry_f(parse_queue_entry_f),
      .parse_queue_close_f(parse_queue_close_f),
      .parse_queue_close_data_f(parse_queue_close_data_f),
      .sched_queue_pop(sched_queue_pop),
      .restart_queue_load(restart_load),
      .restart_queue_open(restart_rewind.open),
      .restart_queue_entry(restart_entry),
      .queue_count(queue_count),
      .queue_sched_head(queue_sched_head)
  );

  // Executor, stopped once the decode is no longer needed
  logic out_sched_enable;

  assign out_sched_enable = !job_stop && !restart_sched_hold;
  logic sched_lanes_valid_sc;
  lzd_plan_t sched_lanes_plan_sc;
  pos_t sched_restart_out_pos;
  logic sched_restart_halted;

  rga_lzd_sched sched (
      .clk(clk),
      .rst_n(rst_n),
      .job_sched_clear(job_clear),
      .out_sched_enable(out_sched_enable),
      .restart_sched_load(restart_load),
      .restart_sched_out_len(restart_rewind.out_len),
      .stream_write_pos(stream_write_pos),
      .queue_count(queue_count),
      .queue_sched_head(queue_sched_head),
      .sched_queue_pop(sched_queue_pop),
      .sched_restart_out_pos(sched_restart_out_pos),
      .sched_restart_halted(sched_restart_halted),
      .sched_stream_read(sched_stream_read),
      .sched_stream_read_start(sched_stream_read_start),
      .sched_lanes_valid_sc(sched_lanes_valid_sc),
      .sched_lanes_plan_sc(sched_lanes_plan_sc)
  );

  logic [BANKS-1:0] lanes_history_read;
  logic [SLOTS-1:0][BANKS-1:0][HISTORY_ROW_WIDTH-1:0] lanes_history_row;
  logic lanes_gather_valid_ln;
  logic lanes_gather_error_ln;
  logic lanes_gather_last_ln;
  pos_t lanes_gather_out_pos_ln;
  lane_count_t lanes_gather_count_ln;
  seg_t lanes_gather_line_seg_ln;
  byte_t [LANES-1:0] lanes_gather_literal_ln;
  lzd_lane_sel_t [LANES-1:0] lanes_gather_sel_ln;
  logic [SLOTS-1:0][RECENT_INDEX_WIDTH-1:0] lanes_gather_far_base_ln;
  logic [SLOTS-1:0][LANES-1:0] lanes_gather_far_recent_ln;

  rga_lzd_lanes lanes (
      .clk(clk),
      .rst_n(rst_n),
      .job_lanes_clear(job_clear),
      .sched_lanes_valid_sc(sched_lanes_valid_sc),
      .sched_lanes_plan_sc(sched_lanes_plan_sc),
      .stream_lanes_window(stream_lanes_window),
      .restart_lanes_load(restart_load),
      .restart_lanes_release_pos(restart_release_pos),
      .restart_lanes_restore(restart_restore_read),
      .restart_lanes_restore_row(restart_restore_row),
      .stream_seg_end_valid(stream_seg_end_valid),
      .stream_seg_end_pos(stream_seg_end_pos),
      .lanes_history_read(lanes_history_read),
      .lanes_history_row(lanes_history_row),
      .lanes_stream_release_pos_ln(release_pos),
      .lanes_gather_valid_ln(lanes_gather_valid_ln),
      .lanes_gather_error_ln(lanes_gather_error_ln),
      .lanes_gather_last_ln(lanes_gather_last_ln),
      .lanes_gather_out_pos_ln(lanes_gather_out_pos_ln),
      .lanes_gather_count_ln(lanes_gather_count_ln),
      .lanes_gather_line_seg_ln(lanes_gather_line_seg_ln),
      .lanes_gather_literal_ln(lanes_gather_literal_ln),
      .lanes_gather_sel_ln(lanes_gather_sel_ln),
      .lanes_gather_far_base_ln(lanes_gather_far_base_ln),
      .lanes_gather_far_recent_ln(lanes_gather_far_recent_ln)
  );

  logic gather_out_line_valid_wb;
  lzd_out_line_t gather_out_line_wb;
  logic gather_out_abort_wb;
  logic [6:0] gather_out_abort_line_wb;
  logic gather_out_final_wb;
  logic gather_out_early_valid_ga;
  lzd_out_line_t gather_out_early_line_ga;
  logic gather_out_early_final_ga;

  rga_lzd_gather gather (
      .clk(clk),
      .rst_n(rst_n),
      .job_gather_clear(job_clear),
      .lanes_history_read(lanes_history_read),
      .lanes_history_row(lanes_history_row),
      .restart_gather_restore(restart_restore_write),
      .restart_gather_restore_enable(restart_restore_enable),
      .restart_gather_restore_row(restart_restore_line),
      .lanes_gather_valid_ln(lanes_gather_valid_ln),
      .lanes_gather_error_ln(lanes_gather_error_ln),
      .lanes_gather_last_ln(lanes_gather_last_ln),
      .lanes_gather_out_pos_ln(lanes_gather_out_pos_ln),
      .lanes_gather_count_ln(lanes_gather_count_ln),
      .lanes_gather_line_seg_ln(lanes_gather_line_seg_ln),
      .lanes_gather_literal_ln(lanes_gather_literal_ln),
      .lanes_gather_sel_ln(lanes_gather_sel_ln),
      .lanes_gather_far_base_ln(lanes_gather_far_base_ln),
      .lanes_gather_far_recent_ln(lanes_gather_far_recent_ln),
      .gather_out_line_valid_wb(gather_out_line_valid_wb),
      .gather_out_line_wb(gather_out_line_wb),
      .gather_out_abort_wb(gather_out_abort_wb),
      .gather_out_abort_line_wb(gather_out_abort_line_wb),
      .gather_out_final_wb(gather_out_final_wb),
      .gather_out_early_valid_ga(gather_out_early_valid_ga),
      .gather_out_early_line_ga(gather_out_early_line_ga),
      .gather_out_early_final_ga(gather_out_early_final_ga)
  );

  // Line release
  rga_lzd_out out (
      .clk(clk),
      .rst_n(rst_n),
      .job_out_clear(job_clear),
      .job_out_job(job),
      .gather_out_line_valid_wb(gather_out_line_valid_wb),
      .gather_out_line_wb(gather_out_line_wb),
      .gather_out_abort_wb(gather_out_abort_wb),
      .gather_out_abort_line_wb(gather_out_abort_line_wb),
      .gather_out_final_wb(gather_out_final_wb),
      .gather_out_early_valid_ga(gather_out_early_valid_ga),
      .gather_out_early_line_ga(gather_out_early_line_ga),
      .gather_out_early_final_ga(gather_out_early_final_ga),
      .in_out_verdict_valid(integ_lzd_verdict_valid),
      .in_out_verdict(integ_lzd_verdict),
      .job_out_judged(job_judged),
      .restart_out_clear(restart_clear),
      .restart_out_load(restart_load),
      .restart_out_seg(restart_seg),
      .restart_out_lines_complete(restart_lines_complete),
      .out_lines_complete(out_lines_complete),
      .out_verdict_seen(verdict_seen),
      .out_job_stop(job_stop),
      .out_job_done(out_done),
      .out_host_valid(lzd_host_line_valid),
      .out_host_ready(host_lzd_line_ready),
      .out_host_line(lzd_host_line),
      .out_fill_valid(lzd_pbuf_fill_valid),
      .out_fill_ready(pbuf_lzd_fill_ready),
      .out_fill_line(lzd_pbuf_fill)
  );

  // Restart
  rga_lzd_restart restart (
      .clk(clk),
      .rst_n(rst_n),
      .job_restart_clear(job_clear),
      .job_restart_host(job.kind == LZD_HOST_READ),
      .job_restart_req_line(6'(job.req_line - job.first_line)),
      .in_restart_request(restart_request),
      .in_restart_seg(integ_lzd_beat.seg),
      .in_restart_accept(beat_accept),
      .parse_restart_span_f(parse_restart_span_f),
      .stream_seg_end_valid(stream_seg_end_valid),
      .stream_seg_end_pos(stream_seg_end_pos),
      .sched_restart_out_pos(sched_restart_out_pos),
      .sched_restart_halted(sched_restart_halted),
      .job_restart_stop(job_stop),
      .lanes_restart_release_pos(release_pos),
      .out_restart_lines_complete(out_lines_complete),
      .restart_hold(restart_hold),
      .restart_sched_hold(restart_sched_hold),
      .restart_taken(restart_taken),
      .restart_clear(restart_clear),
      .restart_seg(restart_seg),
      .restart_load(restart_load),
      .restart_rewind(restart_rewind),
      .restart_release_pos(restart_release_pos),
      .restart_lines_complete(restart_lines_complete),
      .restart_restore_read(restart_restore_read),
      .restart_restore_row(restart_restore_row),
      .restart_restore_write(restart_restore_write),
      .restart_restore_enable(restart_restore_enable),
      .restart_restore_line(restart_restore_line)
  );

endmodule
