// LZ4 decoder restart after a corrected segment
//
// For every segment boundary we keep the sequence that contains it, as the
// fetch stage finishes it. A beat with restart set starts the corrected
// segment again at its first byte. We let the executor reach that sequence,
// drain the pipeline and then load the decoder at the sequence's token, or
// in the middle of its literal run when the run's start has already left the
// stream buffer, and refill the recent lines from the history RAM.
module rga_lzd_restart
  import rga_lzd_pkg::*;
(
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    input  logic                                                    job_restart_clear,
    input  logic                                                    job_restart_host,
    input  logic          [             5:0]                        job_restart_req_line,
    input  logic                                                    in_restart_request,
    input  seg_t                                                    in_restart_seg,
    input  logic                                                    in_restart_accept,
    input  lzd_seq_span_t [       SLOTS-1:0]                        parse_restart_span_f,
    input  logic          [    SEGMENTS-1:0]                        stream_seg_end_valid,
    input  pos_t          [    SEGMENTS-1:0]                        stream_seg_end_pos,
    input  pos_t                                                    sched_restart_out_pos,
    input  logic                                                    sched_restart_halted,
    input  logic                                                    job_restart_stop,
    input  pos_t                                                    lanes_restart_release_pos,
    input  logic          [             6:0]                        out_restart_lines_complete,
    output logic                                                    restart_hold,
    output logic                                                    restart_sched_hold,
    output logic                                                    restart_taken,
    output logic                                                    restart_clear,
    output seg_t                                                    restart_seg,
    output logic                                                    restart_load,
    output lzd_rewind_t                                             restart_rewind,
    output pos_t                                                    restart_release_pos,
    output logic          [             6:0]                        restart_lines_complete,
    output logic                                                    restart_restore_read,
    output logic          [RECENT_LINES-1:0][HISTORY_ROW_WIDTH-1:0] restart_restore_row,
    output logic                                                    restart_restore_write,
    output logic          [RECENT_LINES-1:0]                        restart_restore_enable,
    output logic          [RECENT_LINES-1:0][HISTORY_ROW_WIDTH-1:0] restart_restore_line
);

  typedef enum logic [2:0] {
    RESTART_IDLE,
    RESTART_WAIT,
    RESTART_DRAIN,
    RESTART_LOAD,
    RESTART_RESTORE
  } restart_state_e;

  localparam int unsigned DRAIN_CYCLES = 4;
  localparam int unsigned DRAIN_WIDTH = $clog2(DRAIN_CYCLES + 1);

  restart_state_e state_rs;
  logic [DRAIN_WIDTH-1:0] drain_rs;
  seg_t seg_rs;
  logic taken_rs;
  logic [SEGMENTS-1:0] check_valid_rs;
  lzd_check_t [SEGMENTS-1:0] check_rs;
  logic [RECENT_LINES-1:0] restore_enable_rs;
  lzd_seq_span_t [SLOTS-1:0] span_rs;
  lzd_rewind_t rewind_rs;
  logic [6:0] rewind_line_rs;
  logic rewind_needed_rs;

  // Finished sequences are compared a cycle later, off the fetch stage's
  // late paths. Those of the cycle the decoder is loaded are dropped.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      span_rs <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        span_rs[slot] <= parse_restart_span_f[slot];
        if (restart_clear || job_restart_clear) begin
          span_rs[slot].valid <= 1'b0;
        end
      end
    end
  end

  // Checkpoints: the first sequence that ends after each boundary. Segment 0
  // always restarts at the first token.
  logic [SEGMENTS-1:0] capture;
  lzd_check_t [SEGMENTS-1:0] capture_check;

  always_comb begin
    capture = '0;
    capture_check = '0;
    for (int seg = 1; seg < SEGMENTS; seg++) begin
      for (int slot = SLOTS - 1; slot >= 0; slot--) begin
        if (stream_seg_end_valid[seg-1] && span_rs[slot].valid &&
            (span_rs[slot].check.token_pos <= stream_seg_end_pos[seg-1]) &&
            (span_rs[slot].unbounded || (stream_seg_end_pos[seg-1] < span_rs[slot].end_pos))) begin
          capture[seg] = 1'b1;
          capture_check[seg] = span_rs[slot].check;
        end
      end
    end
  end

  // Reach of every checkpoint, a cycle behind it. A checkpoint is written
  // once, so the lag only delays the reach by a cycle, and the selected
  // segment then costs no more than a four-way select.
  pos_t [SEGMENTS-1:0] boundary_all;
  logic [SEGMENTS-1:0] reach_valid_rs;
  pos_t [SEGMENTS-1:0] literal_reach_rs;
  length_t [SEGMENTS-1:0] target_len_rs;

  always_comb begin
    for (int seg = 0; seg < SEGMENTS; seg++) begin
      boundary_all[seg] = (seg == 0) ? '0 : stream_seg_end_pos[(seg+SEGMENTS-1)%SEGMENTS];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reach_valid_rs <= '0;
    end else begin
      reach_valid_rs <= (restart_clear || job_restart_clear) ? '0 : check_valid_rs;
    end
  end

  always_ff @(posedge clk) begin
    for (int seg = 0; seg < SEGMENTS; seg++) begin
      pos_t literal_end;
      pos_t literal_reach;
      literal_end = check_rs[seg].literal_pos + pos_t'(check_rs[seg].literal_len);
      literal_reach = (boundary_all[seg] > check_rs[seg].literal_pos) ?
          ((boundary_all[seg] < literal_end) ? boundary_all[seg] : literal_end) -
          check_rs[seg].literal_pos : '0;
      literal_reach_rs[seg] <= literal_reach;
      target_len_rs[seg] <= check_rs[seg].out_len + length_t'(literal_reach);
    end
  end

  // Selected checkpoint and its boundary
  lzd_check_t check;
  pos_t boundary;
  logic check_valid;
  logic reach_valid;
  pos_t literal_reach;
  length_t target_len;

  assign check = check_rs[seg_rs];
  assign check_valid = check_valid_rs[seg_rs];
  assign boundary = boundary_all[seg_rs];
  assign reach_valid = reach_valid_rs[seg_rs];
  assign literal_reach = literal_reach_rs[seg_rs];
  assign target_len = target_len_rs[seg_rs];

  // Rewind point. The token restart needs the bytes from the token on,
  // which are either still in the stream buffer or among the 32 bytes saved
  // before the boundary. Otherwise the run's literals up to the boundary, or
  // as many as were executed, are kept and the run continues open.
  //
  // The rewind is worked out while the pipeline drains and loaded from
  // registers, in three register steps because its adds and compares do not
  // fit in one cycle. The executor is held from the first drain cycle, and
  // the lanes stage settles a cycle later, so with four drain cycles the last
  // step holds the final values when the decoder is loaded.
  logic rewind_step;
  logic token_restart;
  pos_t executed;

  assign rewind_step = (state_rs == RESTART_WAIT) || (state_rs == RESTART_DRAIN);
  assign token_restart = (lanes_restart_release_pos <= check.token_pos) ||
      (boundary <= check.literal_pos);
  assign executed = (sched_restart_out_pos > pos_t'(check.out_len)) ?
      sched_restart_out_pos - pos_t'(check.out_len) : '0;

  lzd_check_t check_rw;
  logic reach_valid_rw;
  logic rewind_valid_rs;
  logic [6:0] rewind_line;
  logic token_restart_rw;
  pos_t executed_rw;
  pos_t literal_reach_rw;

  // The valid bits clear outside a restart, so a restart that is loaded
  // straight from the wait sees none of an earlier one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reach_valid_rw   <= 1'b0;
      rewind_valid_rs  <= 1'b0;
      rewind_needed_rs <= 1'b0;
    end else if (!rewind_step) begin
      reach_valid_rw   <= 1'b0;
      rewind_valid_rs  <= 1'b0;
      rewind_needed_rs <= 1'b0;
    end else begin
      reach_valid_rw <= reach_valid;
      rewind_valid_rs <= reach_valid_rw;
      rewind_needed_rs <= rewind_valid_rs &&
          (!job_restart_host || ({1'b0, job_restart_req_line} >= rewind_line));
    end
  end

  always_ff @(posedge clk) begin
    if (rewind_step) begin
      check_rw <= check;
      token_restart_rw <= token_restart;
      executed_rw <= executed;
      literal_reach_rw <= literal_reach;
    end
  end

  pos_t kept;
  lzd_rewind_t rewind;

  assign kept = (executed_rw < literal_reach_rw) ? executed_rw : literal_reach_rw;

  always_comb begin
    rewind = '0;
    rewind.check = check_rw;
    if (token_restart_rw) begin
      rewind.resume_pos = check_rw.token_pos;
      rewind.out_len = check_rw.out_len;
    end else begin
      rewind.open = 1'b1;
      rewind.resume_pos = check_rw.literal_pos + kept;
      rewind.out_len = check_rw.out_len + length_t'(kept);
      rewind.open_len = check_rw.literal_len - length_t'(kept);
    end
  end

  always_ff @(posedge clk) begin
    if (rewind_step) begin
      rewind_rs <= rewind;
    end
  end

  // A host read whose line lies before the rewind point needs no rewind
  assign rewind_line = rewind_rs.out_len[LENGTH_WIDTH-1:6];

  always_ff @(posedge clk) begin
    if (rewind_step) begin
      rewind_line_rs <= rewind_line;
    end
  end

  assign restart_rewind = rewind_rs;
  assign restart_release_pos = rewind_rs.resume_pos;
  assign restart_lines_complete = rewind_line_rs;

  // The executor has reached the checkpoint, or can go no further
  logic reached;

  assign reached = reach_valid && ((sched_restart_out_pos >= pos_t'(target_len)) ||
                                   sched_restart_halted || job_restart_stop);

  // Control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_rs <= RESTART_IDLE;
      drain_rs <= '0;
      seg_rs   <= '0;
      taken_rs <= 1'b0;
    end else if (job_restart_clear) begin
      state_rs <= RESTART_IDLE;
      drain_rs <= '0;
      seg_rs   <= '0;
      taken_rs <= 1'b0;
    end else begin
      if (in_restart_accept) begin
        taken_rs <= 1'b0;
      end
      case (state_rs)
        RESTART_IDLE: begin
          if (in_restart_request) begin
            state_rs <= RESTART_WAIT;
            seg_rs   <= in_restart_seg;
          end
        end
        RESTART_WAIT: begin
          if (reached) begin
            state_rs <= RESTART_DRAIN;
            drain_rs <= DRAIN_WIDTH'(DRAIN_CYCLES);
          end else if (!check_valid && (job_restart_stop || sched_restart_halted)) begin
            state_rs <= RESTART_LOAD;
          end
        end
        RESTART_DRAIN: begin
          drain_rs <= drain_rs - 1'b1;
          if (drain_rs == DRAIN_WIDTH'(1)) begin
            state_rs <= RESTART_LOAD;
          end
        end
        RESTART_LOAD: begin
          if (rewind_needed_rs) begin
            state_rs <= RESTART_RESTORE;
          end else begin
            state_rs <= RESTART_IDLE;
            taken_rs <= 1'b1;
          end
        end
        RESTART_RESTORE: begin
          state_rs <= RESTART_IDLE;
          taken_rs <= 1'b1;
        end
        default: begin
          state_rs <= RESTART_IDLE;
        end
      endcase
    end
  end

  assign restart_hold = (state_rs != RESTART_IDLE);
  assign restart_sched_hold = (state_rs == RESTART_DRAIN) || (state_rs == RESTART_LOAD) ||
      (state_rs == RESTART_RESTORE);
  assign restart_taken = taken_rs;
  assign restart_seg = seg_rs;
  assign restart_clear = (state_rs == RESTART_LOAD);
  assign restart_load = (state_rs == RESTART_LOAD) && rewind_needed_rs;

  // Checkpoints of later segments came from bytes that are being replaced
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid_rs <= '0;
      check_rs <= '0;
    end else if (job_restart_clear) begin
      check_valid_rs <= 4'b0001;
      check_rs <= '0;
    end else begin
      for (int seg = 1; seg < SEGMENTS; seg++) begin
        if (restart_clear && (seg_t'(seg) > seg_rs)) begin
          check_valid_rs[seg] <= 1'b0;
        end else if (capture[seg] && !check_valid_rs[seg]) begin
          check_valid_rs[seg] <= 1'b1;
          check_rs[seg] <= capture_check[seg];
        end
      end
    end
  end

  // Recent lines: the three lines before the rewind line, and that line too
  // when it was completed. A line that was never completed is still intact
  // in the recent lines.
  always_comb begin
    for (int row = 0; row < RECENT_LINES; row++) begin
      restart_restore_row[row] = HISTORY_ROW_WIDTH'(rewind_line_rs + 7'(row) - 7'(RECENT_LINES - 1));
    end
  end

  assign restart_restore_read = restart_load;

  always_ff @(posedge clk) begin
    if (restart_load) begin
      restart_restore_line <= restart_restore_row;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restore_enable_rs <= '0;
    end else begin
      for (int row = 0; row < RECENT_LINES; row++) begin
        restore_enable_rs[row] <= restart_load && (rewind_line_rs + 7'(row) >= 7'(RECENT_LINES - 1)) &&
            ((row < RECENT_LINES - 1) || (out_restart_lines_complete > rewind_line_rs));
      end
    end
  end

  assign restart_restore_write  = (state_rs == RESTART_RESTORE);
  assign restart_restore_enable = restore_enable_rs;

endmodule
