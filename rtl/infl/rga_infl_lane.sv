// One Deflate decode lane: two input rings, header and tables, symbol decode,
// copy and line release. The lane takes a next job once every beat and final
// verdict of its current job is in. The next job's beats fill the other ring
// and its header and tables are built while the current job decodes from a
// copy of its own tables, and the two swap when the current job ends.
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
    input  logic                        ecc_lane_failing_valid,
    input  seg_t                        ecc_lane_failing_seg,
    output logic                        lane_host_line_valid,
    input  logic                        host_lane_line_ready,
    output rga_pkg::dec_line_t          lane_host_line,
    output logic                        lane_pbuf_fill_valid,
    input  logic                        pbuf_lane_fill_ready,
    output rga_lzd_pkg::lzd_fill_line_t lane_pbuf_fill,
    output logic                        lane_disp_job_done,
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
  logic [SEGMENTS-1:0] correcting_seen;
  logic [SEGMENTS-1:1] restart_point_valid;
  logic decode_hold_now;
  logic decode_hold;
  logic decode_stop;

  // Next job
  logic next_held;
  rga_lzd_pkg::lzd_job_t next_job;
  logic next_take;
  logic next_room;
  logic swap;
  logic next_chunk_last_seen;
  seg_t next_last_seg;
  logic next_chunk_last_now;
  seg_t next_last_seg_now;
  logic [SEGMENTS-1:0] next_verdict_seen;
  logic [SEGMENTS-1:0] next_verdict_failed;
  logic [SEGMENTS-1:0] next_verdict_seen_now;
  logic [SEGMENTS-1:0] next_verdict_failed_now;
  logic [SEGMENTS-1:0] next_correcting_seen;
  logic [SEGMENTS-1:0] next_correcting_now;
  logic next_verdict_valid;
  logic job_context;
  logic header_context;
  logic beat_context;
  logic header_restart_clear;
  logic restart_clear;
  logic tables_ready;
  logic tables_error;

  assign job_clear = !job_active;

  // What a rewind sets back in each stage, by its kind. The header is
  // cleared for a next job, and the decode and everything after it at the
  // swap.
  assign stage_clear = job_clear || (restart_rewind && (restart_rewind_kind == RESTART_FULL));
  assign header_restart_clear = restart_rewind && ((restart_rewind_kind == RESTART_FULL) ||
      (restart_rewind_kind == RESTART_PREFIX));
  assign header_clear = job_clear || next_take || header_restart_clear;
  assign decode_clear = job_clear || swap || header_restart_clear ||
      (restart_rewind && (restart_rewind_kind == RESTART_LENGTHS));
  assign restart_clear = job_clear || next_take;
  assign decode_rewind = restart_rewind && (restart_rewind_kind == RESTART_DECODE);
  assign bits_rewind = restart_rewind && (restart_rewind_kind != RESTART_DROP) &&
      (restart_rewind_kind != RESTART_FULL);
  assign header_rewind = restart_rewind && (restart_rewind_kind == RESTART_LENGTHS);
  assign out_rewind = restart_rewind && (restart_rewind_kind != RESTART_DROP);

  assign job_start = disp_lane_job_valid && lane_disp_job_ready && !job_active;
  assign next_take = disp_lane_job_valid && lane_disp_job_ready && job_active;
  assign lane_disp_job_ready = !job_active || next_room;
  assign lane_disp_job_done = job_done;
  assign swap = job_done && next_held;
  assign verdicts_needed = SEGMENTS'((1 << (int'(last_seg) + 1)) - 1);
  assign literal_pending = decode_queue_push_d1 || literal_busy;
  assign job_done = job_active && out_done && chunk_last_seen &&
      ((verdict_seen & verdicts_needed) == verdicts_needed) && (queue_count == '0) &&
      !literal_pending;
  assign req_line = chunk_line_t'(job.req_line - job.first_line);
  assign last_line = chunk_line_t'((job.chunk_len >> 6) - 1'b1);
  assign job_stop = out_done;
  assign decode_stop = job_stop || decode_hold;

  // A next job is taken once the current one has all its beats, a final
  // verdict for each segment and its tables in the decode's copy, so no
  // resend of the current job can follow and the header is free. The cycle
  // of the current job's end is left out to keep the swap simple.
  assign next_room = job_active && !next_held && chunk_last_seen &&
      ((verdict_seen & verdicts_needed) == verdicts_needed) && tables_ready && !job_done;

  // Rings: the current job reads one, and a next job fills the other. The
  // header works on the next job's ring while one is held.
  assign header_context = next_held ? !job_context : job_context;
  assign beat_context = header_context;

  // Input is dropped once the decode has ended or the line is out. The first
  // beat of a resend waits for its rewind, and a next job's resend waits
  // until that job has become the current one.
  logic [1:0] ring_room;
  logic [1:0] ring_write;

  always_comb begin
    if (!job_active) begin
      lane_integ_beat_ready = 1'b0;
    end else if (integ_lane_beat.restart) begin
      lane_integ_beat_ready = restart_take;
    end else if (next_held) begin
      lane_integ_beat_ready = !next_chunk_last_seen && ring_room[beat_context];
    end else begin
      lane_integ_beat_ready = !chunk_last_seen &&
          (decode_stop || decode_finished || ring_room[job_context]);
    end
  end

  assign beat_accept = integ_lane_beat_valid && lane_integ_beat_ready;
  assign bits_write  = beat_accept && (next_held || (!decode_stop && !decode_finished));

  always_comb begin
    ring_write = '0;
    ring_write[beat_context] = bits_write;
  end

  // Beats and final verdicts of the next job, with this cycle's included
  assign next_chunk_last_now = next_chunk_last_seen ||
      (next_held && beat_accept && integ_lane_beat.chunk_last);
  assign next_last_seg_now = (next_held && beat_accept && integ_lane_beat.chunk_last) ?
      integ_lane_beat.seg : next_last_seg;
  assign next_verdict_valid = next_held && integ_lane_verdict_valid &&
      !integ_lane_verdict.correcting;

  always_comb begin
    next_verdict_seen_now   = next_verdict_seen;
    next_verdict_failed_now = next_verdict_failed;
    if (next_verdict_valid) begin
      next_verdict_seen_now[integ_lane_verdict.seg] = 1'b1;
      if (!integ_lane_verdict.pass) begin
        next_verdict_failed_now[integ_lane_verdict.seg] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_active <= 1'b0;
      chunk_last_seen <= 1'b0;
      last_seg <= '0;
      next_held <= 1'b0;
      next_chunk_last_seen <= 1'b0;
      next_last_seg <= '0;
      next_verdict_seen <= '0;
      next_verdict_failed <= '0;
      job_context <= 1'b0;
    end else begin
      if (job_start) begin
        job_active <= 1'b1;
        chunk_last_seen <= 1'b0;
        last_seg <= '0;
      end else if (swap) begin
        chunk_last_seen <= next_chunk_last_now;
        last_seg <= next_last_seg_now;
      end else if (job_done) begin
        job_active <= 1'b0;
      end else if (!next_held && beat_accept && integ_lane_beat.chunk_last) begin
        chunk_last_seen <= 1'b1;
        last_seg <= integ_lane_beat.seg;
      end else if (!next_held && beat_accept && integ_lane_beat.restart) begin
        chunk_last_seen <= 1'b0;
      end
      if (next_take) begin
        next_held <= 1'b1;
        next_chunk_last_seen <= 1'b0;
        next_last_seg <= '0;
        next_verdict_seen <= '0;
        next_verdict_failed <= '0;
      end else if (swap) begin
        next_held   <= 1'b0;
        job_context <= !job_context;
      end else if (next_held) begin
        next_chunk_last_seen <= next_chunk_last_now;
        next_last_seg <= next_last_seg_now;
        next_verdict_seen <= next_verdict_seen_now;
        next_verdict_failed <= next_verdict_failed_now;
      end
    end
  end

  // Segments under correction. The error path names a failing segment of
  // the current job as soon as it fetches its check bytes, well before the
  // segment's verdict comes behind its beats. After that the latest verdict
  // of each segment decides, and a rewind clears the resent ones, whose new
  // verdicts follow the resend. A next job keeps its own until the swap.
  always_comb begin
    next_correcting_now = next_correcting_seen;
    if (next_held && integ_lane_verdict_valid) begin
      next_correcting_now[integ_lane_verdict.seg] = integ_lane_verdict.correcting;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      correcting_seen <= '0;
      next_correcting_seen <= '0;
    end else begin
      if (job_start) begin
        correcting_seen <= '0;
      end else if (swap) begin
        correcting_seen <= next_correcting_now;
      end else begin
        if (!next_held && ecc_lane_failing_valid) begin
          correcting_seen[ecc_lane_failing_seg] <= 1'b1;
        end
        if (!next_held && integ_lane_verdict_valid) begin
          correcting_seen[integ_lane_verdict.seg] <= integ_lane_verdict.correcting;
        end
        if (restart_rewind) begin
          for (int unsigned seg = 0; seg < SEGMENTS; seg++) begin
            if (seg >= 32'(restart_rewind_seg)) begin
              correcting_seen[seg] <= 1'b0;
            end
          end
        end
      end
      if (next_take) begin
        next_correcting_seen <= '0;
      end else if (next_held) begin
        next_correcting_seen <= next_correcting_now;
      end
    end
  end

  // The decode stops at a segment under correction once a step has crossed
  // into it (at once for segment 0), and the rest of the first pass is taken
  // and dropped. Everything decoded before the boundary is good, so the
  // rewind can follow the resend's first beat at once instead of waiting for
  // the first pass to run out. A checkpoint inside the header is left to the
  // first pass until the tables are built, because a header rewind expects
  // a finished header.
  always_comb begin
    decode_hold_now = correcting_seen[0];
    for (int unsigned seg = 1; seg < SEGMENTS; seg++) begin
      if (correcting_seen[seg] && restart_point_valid[seg] && tables_ready) begin
        decode_hold_now = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decode_hold <= 1'b0;
    end else if (job_clear || swap || restart_rewind) begin
      decode_hold <= 1'b0;
    end else begin
      decode_hold <= decode_hold_now;
    end
  end

  always_ff @(posedge clk) begin
    if (job_start) begin
      job <= disp_lane_job;
    end else if (swap) begin
      job <= next_job;
    end
    if (next_take) begin
      next_job <= disp_lane_job;
    end
  end

  // Input rings
  window_t bits_window;
  bit_pos_t bits_read_pos;
  bit_pos_t bits_avail;
  logic bits_ended;
  logic [SEGMENTS-1:0] bits_seg_end_valid;
  bit_pos_t [SEGMENTS-1:0] bits_seg_end_pos;
  window_t header_window;
  bit_pos_t header_read_pos;
  bit_pos_t header_avail;
  logic header_ended;
  logic [SEGMENTS-1:0] header_seg_end_valid;
  bit_pos_t [SEGMENTS-1:0] header_seg_end_pos;
  logic [6:0] header_bits_consume;
  logic [6:0] decode_bits_consume;
  window_t ring_window[2];
  bit_pos_t ring_read_pos[2];
  bit_pos_t ring_avail[2];
  logic [1:0] ring_ended;
  logic [SEGMENTS-1:0] ring_seg_end_valid[2];
  bit_pos_t [SEGMENTS-1:0] ring_seg_end_pos[2];

  for (genvar ring = 0; ring < 2; ring++) begin : g_ring
    logic ring_clear;
    logic ring_of_job;
    logic ring_of_header;
    logic [6:0] ring_consume;

    // A ring is cleared for the job that takes it, and by a rewind of the
    // whole job, which is always on the current ring
    assign ring_of_job = job_context == 1'(ring);
    assign ring_of_header = header_context == 1'(ring);
    assign ring_clear = job_clear || (next_take && !ring_of_job) || (stage_clear && ring_of_job);
    assign ring_consume = (ring_of_job ? decode_bits_consume : '0) |
        (ring_of_header ? header_bits_consume : '0);

    rga_infl_bits bits (
        .clk(clk),
        .rst_n(rst_n),
        .job_bits_clear(ring_clear),
        .in_bits_write(ring_write[ring]),
        .in_bits_data(integ_lane_beat.data),
        .in_bits_count(integ_lane_beat.count),
        .in_bits_seg(integ_lane_beat.seg),
        .in_bits_seg_last(integ_lane_beat.seg_last),
        .in_bits_chunk_last(integ_lane_beat.chunk_last),
        .decode_bits_consume(ring_consume),
        .bits_window(ring_window[ring]),
        .bits_read_pos(ring_read_pos[ring]),
        .bits_avail(ring_avail[ring]),
        .bits_room(ring_room[ring]),
        .bits_ended(ring_ended[ring]),
        .bits_seg_end_valid(ring_seg_end_valid[ring]),
        .bits_seg_end_pos(ring_seg_end_pos[ring]),
        .restart_bits_capture(restart_bits_capture && ring_of_header),
        .restart_bits_save(ring_of_header ? restart_bits_save : '0),
        .restart_bits_save_prefix(restart_bits_save_prefix),
        .restart_bits_rewind(bits_rewind && ring_of_job),
        .restart_bits_seg(restart_rewind_seg),
        .restart_bits_read_pos(restart_rewind_read_pos)
    );
  end

  assign bits_window = ring_window[job_context];
  assign bits_read_pos = ring_read_pos[job_context];
  assign bits_avail = ring_avail[job_context];
  assign bits_ended = ring_ended[job_context];
  assign bits_seg_end_valid = ring_seg_end_valid[job_context];
  assign bits_seg_end_pos = ring_seg_end_pos[job_context];
  assign header_window = ring_window[header_context];
  assign header_read_pos = ring_read_pos[header_context];
  assign header_avail = ring_avail[header_context];
  assign header_ended = ring_ended[header_context];
  assign header_seg_end_valid = ring_seg_end_valid[header_context];
  assign header_seg_end_pos = ring_seg_end_pos[header_context];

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
      .bits_window(header_window),
      .bits_avail(header_avail),
      .bits_ended(header_ended),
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

  // Tables of the decoding job. They follow the header while it works for the
  // current job and hold while it builds a next job's tables. A rewind into
  // the header drops the copy's ready and fault in the same cycle, because
  // the decode is cleared then and must not step on the old tables. The
  // header flags a fault for one cycle only, so a next job's fault is kept
  // here and handed to the decode in the cycle after the swap.
  logic tables_load;
  logic tables_drop;
  code_slot_t [DIST_SYMBOLS-1:0] tables_dist;
  code_sum_t tables_litlen_sum;
  code_match_t [DIST_SYMBOLS-1:0] tables_dist_match;
  code_match_t [SPECIALS-1:0] tables_special;
  code_len_t [SPECIALS-1:0] tables_special_len;
  fmt_error_e tables_error_kind;

  logic next_header_error;
  fmt_error_e next_header_error_kind;

  assign tables_load = !next_held || swap;
  assign tables_drop = job_clear || header_restart_clear || header_rewind;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_header_error <= 1'b0;
      next_header_error_kind <= FMT_NONE;
    end else if (!next_held || swap) begin
      next_header_error <= 1'b0;
      next_header_error_kind <= FMT_NONE;
    end else if (header_decode_error) begin
      next_header_error <= 1'b1;
      next_header_error_kind <= header_decode_error_kind;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tables_ready <= 1'b0;
      tables_error <= 1'b0;
      tables_error_kind <= FMT_NONE;
    end else begin
      if (tables_load) begin
        tables_ready <= header_decode_ready && !tables_drop;
      end
      if (swap && next_header_error) begin
        tables_error <= 1'b1;
        tables_error_kind <= next_header_error_kind;
      end else begin
        tables_error <= tables_load && header_decode_error && !tables_drop;
        tables_error_kind <= header_decode_error_kind;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tables_load) begin
      tables_dist <= header_decode_dist;
      tables_litlen_sum <= header_decode_litlen_sum;
      tables_dist_match <= header_decode_dist_match;
      tables_special <= header_decode_special;
      tables_special_len <= header_decode_special_len;
    end
  end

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
      .job_decode_stop(decode_stop),
      .job_decode_chunk_len(job.chunk_len),
      .bits_window(bits_window),
      .bits_avail(bits_avail),
      .bits_ended(bits_ended),
      .bits_read_pos(bits_read_pos),
      .bits_seg_end_valid(bits_seg_end_valid),
      .bits_seg_end_pos(bits_seg_end_pos),
      .header_decode_ready(tables_ready),
      .header_decode_dist(tables_dist),
      .header_decode_litlen_sum(tables_litlen_sum),
      .header_decode_dist_match(tables_dist_match),
      .header_decode_special(tables_special),
      .header_decode_special_len(tables_special_len),
      .header_decode_error(tables_error),
      .header_decode_error_kind(tables_error_kind),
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
      .header_literal_bank(header_context),
      .header_literal_write(header_literal_write),
      .header_literal_group(header_literal_group),
      .header_literal_lengths(header_literal_lengths),
      .header_literal_counts(header_literal_counts),
      .decode_literal_bank(job_context),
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

  // Restart. The checkpoints belong to the job the header works for, so
  // they are cleared when a next job is taken, and the current job's steps
  // are left out while a next job is held. The current job can no longer be
  // resent then.
  logic restart_decode_step;
  logic restart_decode_error;

  assign lane_quiet = (decode_finished || decode_stop) && (queue_count == '0) &&
      !literal_pending && exec_restart_idle && !next_held;
  assign restart_decode_step = decode_restart_step && !next_held;
  assign restart_decode_error = decode_restart_error && !next_held;

  rga_infl_restart restart (
      .clk(clk),
      .rst_n(rst_n),
      .job_restart_clear(restart_clear),
      .integ_restart_beat_valid(integ_lane_beat_valid && job_active),
      .integ_restart_beat_restart(integ_lane_beat.restart),
      .integ_restart_beat_seg(integ_lane_beat.seg),
      .bits_read_pos(header_read_pos),
      .bits_seg_end_valid(header_seg_end_valid),
      .bits_seg_end_pos(header_seg_end_pos),
      .header_restart_step(header_restart_step),
      .header_restart_prefix(header_restart_prefix),
      .header_restart_error(header_restart_error),
      .header_restart_length_index(header_restart_length_index),
      .header_restart_previous_len(header_restart_previous_len),
      .decode_restart_step(restart_decode_step),
      .decode_restart_error(restart_decode_error),
      .decode_restart_out_total(decode_restart_out_total),
      .lane_restart_quiet(lane_quiet),
      .lane_restart_stopped(job_stop),
      .restart_bits_capture(restart_bits_capture),
      .restart_bits_save(restart_bits_save),
      .restart_bits_save_prefix(restart_bits_save_prefix),
      .restart_take(restart_take),
      .restart_rewind(restart_rewind),
      .restart_rewind_kind(restart_rewind_kind),
      .restart_point_valid(restart_point_valid),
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
    end else if (job_start || swap || out_rewind || format_error_resent) begin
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
      .job_out_clear(job_clear || swap),
      .job_out_verdict_seen(swap ? next_verdict_seen_now : '0),
      .job_out_verdict_failed(swap ? next_verdict_failed_now : '0),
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
      .in_out_verdict_valid(integ_lane_verdict_valid && !next_held),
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
