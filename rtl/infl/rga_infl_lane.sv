// One Deflate decode lane: input ring, header and tables, symbol decode, copy
// and line release, for one chunk at a time
module rga_infl_lane
  import rga_infl_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        disp_lane_job_valid,
    output logic                        lane_disp_job_ready,
    input  rga_lzd_pkg::lzd_job_t       disp_lane_job,
    input  logic                        integ_lane_beat_valid,
    output logic                        lane_integ_beat_ready,
    input  rga_pkg::dec_beat_t          integ_lane_beat,
    input  logic                        integ_lane_verdict_valid,
    input  rga_pkg::seg_verdict_t       integ_lane_verdict,
    output logic                        lane_host_line_valid,
    input  logic                        host_lane_line_ready,
    output rga_pkg::dec_line_t          lane_host_line,
    output logic                        lane_pbuf_fill_valid,
    input  logic                        pbuf_lane_fill_ready,
    output rga_lzd_pkg::lzd_fill_line_t lane_pbuf_fill,
    output logic                        lane_format_error,
    output fmt_error_e                  lane_format_error_kind
);

  // Job control
  logic job_active;
  rga_lzd_pkg::lzd_job_t job;
  logic job_clear;
  logic job_start;
  logic chunk_last_seen;
  seg_t last_seg;
  logic [SEGMENTS-1:0] verdicts_needed;
  logic [SEGMENTS-1:0] verdict_seen;
  logic out_done;
  logic job_done;
  chunk_line_t req_line;
  chunk_line_t last_line;
  logic beat_accept;
  logic bits_write;
  logic bits_room;
  logic decode_finished;
  logic job_stop;
  logic [ENTRY_COUNT_WIDTH-1:0] queue_count;
  logic decode_queue_push_d1;
  logic literal_queue_push;
  logic literal_busy;
  logic literal_pending;
  logic stage_clear;
  logic header_clear;
  logic decode_clear;
  logic decode_rewind;
  logic bits_rewind;
  logic header_rewind;
  logic out_rewind;
  logic restart_take;
  logic restart_rewind;
  restart_kind_e restart_rewind_kind;
  seg_t restart_rewind_seg;
  bit_pos_t restart_rewind_read_pos;
  length_index_t restart_rewind_length_index;
  code_len_t restart_rewind_previous_len;
  out_pos_t restart_rewind_out_pos;
  logic restart_bits_capture;
  logic [SEGMENTS-1:0] restart_bits_save;
  logic restart_bits_save_prefix;
  logic decode_error_d1;
  fmt_error_e decode_error_kind_d1;
  logic format_error_seen;
  fmt_error_e format_error_kind;
  logic exec_restart_idle;
  logic lane_quiet;
  logic crc_failed;

  assign job_clear = !job_active;

  // What a rewind sets back in each stage, by its kind
  assign stage_clear = job_clear || (restart_rewind && (restart_rewind_kind == RESTART_FULL));
  assign header_clear = stage_clear || (restart_rewind && (restart_rewind_kind == RESTART_PREFIX));
  assign decode_clear = header_clear || (restart_rewind && (restart_rewind_kind == RESTART_LENGTHS));
  assign decode_rewind = restart_rewind && (restart_rewind_kind == RESTART_DECODE);
  assign bits_rewind = restart_rewind && (restart_rewind_kind != RESTART_DROP) &&
      (restart_rewind_kind != RESTART_FULL);
  assign header_rewind = restart_rewind && (restart_rewind_kind == RESTART_LENGTHS);
  assign out_rewind = restart_rewind && (restart_rewind_kind != RESTART_DROP);

  assign job_start = disp_lane_job_valid && lane_disp_job_ready;
  assign lane_disp_job_ready = !job_active;
  assign verdicts_needed = SEGMENTS'((1 << (int'(last_seg) + 1)) - 1);
  assign literal_pending = decode_queue_push_d1 || literal_busy;
  assign job_done = job_active && out_done && chunk_last_seen &&
      ((verdict_seen & verdicts_needed) == verdicts_needed) && (queue_count == '0) &&
      !literal_pending;
  assign req_line = chunk_line_t'(job.req_line - job.first_line);
  assign last_line = chunk_line_t'((job.chunk_len >> 6) - 1'b1);
  assign job_stop = out_done;

  // Input is dropped once the decode has ended or the line is out. The first
  // beat of a resend waits for its rewind.
  assign lane_integ_beat_ready = job_active && (integ_lane_beat.restart ? restart_take :
      (!chunk_last_seen && (job_stop || decode_finished || bits_room)));
  assign beat_accept = integ_lane_beat_valid && lane_integ_beat_ready;
  assign bits_write = beat_accept && !job_stop && !decode_finished;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_active <= 1'b0;
      chunk_last_seen <= 1'b0;
      last_seg <= '0;
    end else begin
      if (job_start) begin
        job_active <= 1'b1;
        chunk_last_seen <= 1'b0;
        last_seg <= '0;
      end else if (job_done) begin
        job_active <= 1'b0;
      end
      if (beat_accept && integ_lane_beat.chunk_last) begin
        chunk_last_seen <= 1'b1;
        last_seg <= integ_lane_beat.seg;
      end else if (beat_accept && integ_lane_beat.restart) begin
        chunk_last_seen <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job_start) begin
      job <= disp_lane_job;
    end
  end

  // Input ring
  window_t bits_window;
  bit_pos_t bits_read_pos;
  bit_pos_t bits_avail;
  logic bits_ended;
  logic [SEGMENTS-1:0] bits_seg_end_valid;
  bit_pos_t [SEGMENTS-1:0] bits_seg_end_pos;
  logic [6:0] header_bits_consume;
  logic [6:0] decode_bits_consume;
  logic [6:0] bits_consume;

  assign bits_consume = header_bits_consume | decode_bits_consume;

  rga_infl_bits bits (
      .clk(clk),
      .rst_n(rst_n),
      .job_bits_clear(stage_clear),
      .in_bits_write(bits_write),
      .in_bits_data(integ_lane_beat.data),
      .in_bits_count(integ_lane_beat.count),
      .in_bits_seg(integ_lane_beat.seg),
      .in_bits_seg_last(integ_lane_beat.seg_last),
      .in_bits_chunk_last(integ_lane_beat.chunk_last),
      .decode_bits_consume(bits_consume),
      .bits_window(bits_window),
      .bits_read_pos(bits_read_pos),
      .bits_avail(bits_avail),
      .bits_room(bits_room),
      .bits_ended(bits_ended),
      .bits_seg_end_valid(bits_seg_end_valid),
      .bits_seg_end_pos(bits_seg_end_pos),
      .restart_bits_capture(restart_bits_capture),
      .restart_bits_save(restart_bits_save),
      .restart_bits_save_prefix(restart_bits_save_prefix),
      .restart_bits_rewind(bits_rewind),
      .restart_bits_seg(restart_rewind_seg),
      .restart_bits_read_pos(restart_rewind_read_pos)
  );

  // Header and tables
  logic header_decode_ready;
  code_slot_t [DIST_SYMBOLS-1:0] header_decode_dist;
  code_sum_t header_decode_litlen_sum;
  code_match_t [DIST_SYMBOLS-1:0] header_decode_dist_match;
  code_match_t [SPECIALS-1:0] header_decode_special;
  code_len_t [SPECIALS-1:0] header_decode_special_len;
  logic header_decode_error;
  fmt_error_e header_decode_error_kind;
  logic header_literal_write;
  logic [LITERAL_GROUP_WIDTH-1:0] header_literal_group;
  code_len_t [RANK_GROUP_SIZE-1:0] header_literal_lengths;
  count_t [MAX_CODE_BITS:1] header_literal_counts;
  logic header_restart_step;
  logic header_restart_prefix;
  logic header_restart_error;
  length_index_t header_restart_length_index;
  code_len_t header_restart_previous_len;

  rga_infl_header header (
      .clk(clk),
      .rst_n(rst_n),
      .job_header_clear(header_clear),
      .bits_window(bits_window),
      .bits_avail(bits_avail),
      .bits_ended(bits_ended),
      .header_bits_consume(header_bits_consume),
      .header_decode_ready(header_decode_ready),
      .header_decode_dist(header_decode_dist),
      .header_decode_litlen_sum(header_decode_litlen_sum),
      .header_decode_dist_match(header_decode_dist_match),
      .header_decode_special(header_decode_special),
      .header_decode_special_len(header_decode_special_len),
      .header_literal_write(header_literal_write),
      .header_literal_group(header_literal_group),
      .header_literal_lengths(header_literal_lengths),
      .header_literal_counts(header_literal_counts),
      .header_decode_error(header_decode_error),
      .header_decode_error_kind(header_decode_error_kind),
      .restart_header_lengths(header_rewind),
      .restart_header_length_index(restart_rewind_length_index),
      .restart_header_previous_len(restart_rewind_previous_len),
      .header_restart_step(header_restart_step),
      .header_restart_prefix(header_restart_prefix),
      .header_restart_error(header_restart_error),
      .header_restart_length_index(header_restart_length_index),
      .header_restart_previous_len(header_restart_previous_len)
  );

  // Symbols
  infl_entry_t decode_queue_entry_d1;
  code_slot_t [1:0] decode_literal_code_d1;
  logic decode_restart_step;
  logic decode_restart_error;
  out_pos_t decode_restart_out_total;

  rga_infl_decode decode (
      .clk(clk),
      .rst_n(rst_n),
      .job_decode_clear(decode_clear),
      .job_decode_stop(job_stop),
      .job_decode_chunk_len(job.chunk_len),
      .bits_window(bits_window),
      .bits_avail(bits_avail),
      .bits_ended(bits_ended),
      .bits_read_pos(bits_read_pos),
      .bits_seg_end_valid(bits_seg_end_valid),
      .bits_seg_end_pos(bits_seg_end_pos),
      .header_decode_ready(header_decode_ready),
      .header_decode_dist(header_decode_dist),
      .header_decode_litlen_sum(header_decode_litlen_sum),
      .header_decode_dist_match(header_decode_dist_match),
      .header_decode_special(header_decode_special),
      .header_decode_special_len(header_decode_special_len),
      .header_decode_error(header_decode_error),
      .header_decode_error_kind(header_decode_error_kind),
      .queue_decode_count(queue_count),
      .decode_bits_consume(decode_bits_consume),
      .decode_queue_push_d1(decode_queue_push_d1),
      .decode_queue_entry_d1(decode_queue_entry_d1),
      .decode_literal_code_d1(decode_literal_code_d1),
      .decode_finished(decode_finished),
      .decode_error_d1(decode_error_d1),
      .decode_error_kind_d1(decode_error_kind_d1),
      .restart_decode_rewind(decode_rewind),
      .restart_decode_out_pos(restart_rewind_out_pos),
      .decode_restart_step(decode_restart_step),
      .decode_restart_error(decode_restart_error),
      .decode_restart_out_total(decode_restart_out_total)
  );

  // Literal bytes
  infl_entry_t literal_queue_entry;

  rga_infl_literal literal (
      .clk(clk),
      .rst_n(rst_n),
      .job_literal_clear(decode_clear || decode_rewind),
      .header_literal_write(header_literal_write),
      .header_literal_group(header_literal_group),
      .header_literal_lengths(header_literal_lengths),
      .header_literal_counts(header_literal_counts),
      .decode_literal_valid_d1(decode_queue_push_d1),
      .decode_literal_entry_d1(decode_queue_entry_d1),
      .decode_literal_code_d1(decode_literal_code_d1),
      .literal_queue_push(literal_queue_push),
      .literal_queue_entry(literal_queue_entry),
      .literal_busy(literal_busy)
  );

  // Entry queue
  logic queue_exec_valid;
  infl_entry_t queue_exec_entry;
  logic exec_queue_pop;
  logic queue_push_ready;

  rga_fifo #(
      .DEPTH (ENTRY_QUEUE_DEPTH),
      .data_t(infl_entry_t)
  ) entry_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(literal_queue_push),
      .in_ready(queue_push_ready),
      .in_data(literal_queue_entry),
      .out_valid(queue_exec_valid),
      .out_ready(exec_queue_pop),
      .out_data(queue_exec_entry),
      .fifo_count(queue_count)
  );

  // Copy
  logic exec_out_valid_wr;
  logic out_exec_ready;
  infl_line_t exec_out_line_wr;

  rga_infl_exec exec (
      .clk(clk),
      .rst_n(rst_n),
      .job_exec_clear(decode_clear),
      .job_exec_drop(job_stop),
      .job_exec_last_line(last_line),
      .queue_exec_valid(queue_exec_valid),
      .queue_exec_entry(queue_exec_entry),
      .exec_queue_pop(exec_queue_pop),
      .exec_out_valid_wr(exec_out_valid_wr),
      .out_exec_ready(out_exec_ready),
      .exec_out_line_wr(exec_out_line_wr),
      .restart_exec_rewind(decode_rewind),
      .restart_exec_out_pos(restart_rewind_out_pos),
      .exec_restart_idle(exec_restart_idle)
  );

  // Restart
  assign lane_quiet = (decode_finished || job_stop) && (queue_count == '0) &&
      !literal_pending && exec_restart_idle;

  rga_infl_restart restart (
      .clk(clk),
      .rst_n(rst_n),
      .job_restart_clear(job_clear),
      .integ_restart_beat_valid(integ_lane_beat_valid),
      .integ_restart_beat_restart(integ_lane_beat.restart),
      .integ_restart_beat_seg(integ_lane_beat.seg),
      .bits_read_pos(bits_read_pos),
      .bits_seg_end_valid(bits_seg_end_valid),
      .bits_seg_end_pos(bits_seg_end_pos),
      .header_restart_step(header_restart_step),
      .header_restart_prefix(header_restart_prefix),
      .header_restart_error(header_restart_error),
      .header_restart_length_index(header_restart_length_index),
      .header_restart_previous_len(header_restart_previous_len),
      .decode_restart_step(decode_restart_step),
      .decode_restart_error(decode_restart_error),
      .decode_restart_out_total(decode_restart_out_total),
      .lane_restart_quiet(lane_quiet),
      .lane_restart_stopped(job_stop),
      .restart_bits_capture(restart_bits_capture),
      .restart_bits_save(restart_bits_save),
      .restart_bits_save_prefix(restart_bits_save_prefix),
      .restart_take(restart_take),
      .restart_rewind(restart_rewind),
      .restart_rewind_kind(restart_rewind_kind),
      .restart_rewind_seg(restart_rewind_seg),
      .restart_rewind_read_pos(restart_rewind_read_pos),
      .restart_rewind_length_index(restart_rewind_length_index),
      .restart_rewind_previous_len(restart_rewind_previous_len),
      .restart_rewind_out_pos(restart_rewind_out_pos)
  );

  // Format errors count once per job, at its end, because an error in a
  // segment under correction is cleared by its resend. A job with a segment
  // that failed for good counts none, since its bytes are not the stream.
  // A dropped resend clears the error too when bytes of its segment were in
  // the ring as the error was found, because a stopped job may have decoded
  // past its line into the corrupted bytes.
  logic [SEGMENTS-1:0] format_error_seg_ends;
  logic format_error_resent;

  assign format_error_resent = restart_rewind && (restart_rewind_seg != '0) &&
      format_error_seg_ends[restart_rewind_seg-1'b1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      format_error_seen <= 1'b0;
      format_error_kind <= FMT_NONE;
      format_error_seg_ends <= '0;
    end else if (job_start || out_rewind || format_error_resent) begin
      format_error_seen <= 1'b0;
      format_error_kind <= FMT_NONE;
      format_error_seg_ends <= '0;
    end else if (decode_error_d1) begin
      format_error_seen <= 1'b1;
      format_error_kind <= decode_error_kind_d1;
      format_error_seg_ends <= bits_seg_end_valid;
    end
  end

  assign lane_format_error = job_done && format_error_seen && !crc_failed;
  assign lane_format_error_kind = format_error_kind;

  // Release
  rga_infl_out out (
      .clk(clk),
      .rst_n(rst_n),
      .job_out_clear(job_clear),
      .job_out_kind(job.kind),
      .job_out_tag(job.tag),
      .job_out_first_line(job.first_line),
      .job_out_page_line(job.req_line),
      .job_out_frame(job.frame),
      .job_out_req_line(req_line),
      .job_out_last_line(last_line),
      .exec_out_valid_wr(exec_out_valid_wr),
      .out_exec_ready(out_exec_ready),
      .exec_out_line_wr(exec_out_line_wr),
      .in_out_verdict_valid(integ_lane_verdict_valid),
      .in_out_verdict(integ_lane_verdict),
      .out_verdict_seen(verdict_seen),
      .out_crc_failed(crc_failed),
      .out_job_done(out_done),
      .out_host_valid(lane_host_line_valid),
      .out_host_ready(host_lane_line_ready),
      .out_host_line(lane_host_line),
      .out_fill_valid(lane_pbuf_fill_valid),
      .out_fill_ready(pbuf_lane_fill_ready),
      .out_fill_line(lane_pbuf_fill),
      .job_out_chunk_last_seen(chunk_last_seen),
      .job_out_last_seg(last_seg),
      .restart_out_verdicts(restart_rewind),
      .restart_out_rewind(out_rewind),
      .restart_out_seg(restart_rewind_seg),
      .restart_out_line(7'(restart_rewind_out_pos >> 6))
  );

endmodule
