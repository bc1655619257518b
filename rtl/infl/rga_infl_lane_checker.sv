// rga_infl_lane handshake and invariant checks
module rga_infl_lane_checker
  import rga_infl_pkg::*;
(
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       disp_lane_job_valid,
    input logic                                       lane_disp_job_ready,
    input rga_lzd_pkg::lzd_job_t                      disp_lane_job,
    input logic                                       integ_lane_beat_valid,
    input logic                                       lane_integ_beat_ready,
    input rga_pkg::dec_beat_t                         integ_lane_beat,
    input logic                                       lane_host_line_valid,
    input logic                                       host_lane_line_ready,
    input rga_pkg::dec_line_t                         lane_host_line,
    input logic                                       lane_pbuf_fill_valid,
    input logic                                       pbuf_lane_fill_ready,
    input rga_lzd_pkg::lzd_fill_line_t                lane_pbuf_fill,
    input logic                                       job_active,
    input rga_lzd_pkg::lzd_kind_e                     job_kind,
    input logic                                       job_load,
    input rga_pkg::line_t                             job_load_first_line,
    input logic                                       next_take,
    input logic                                       next_held,
    input logic                                       job_context,
    input logic                                       header_context,
    input logic                                       current_final,
    input logic                                       decode_queue_push_d1,
    input logic                                       queue_push_ready,
    input logic                        [         6:0] header_bits_consume,
    input logic                        [         6:0] decode_bits_consume,
    input bit_pos_t                                   bits_avail,
    input bit_pos_t                                   header_avail,
    input logic                                       header_restart_step,
    input logic                                       decode_restart_step,
    input logic                                       restart_rewind,
    input logic                                       lane_quiet,
    input logic                                       decode_hold,
    input logic                        [SEGMENTS-1:0] correcting_seen
);

  logic host_line_sent;
  rga_pkg::line_t next_fill_line;

  // Partners hold a request until it is taken
  job_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      disp_lane_job_valid && !lane_disp_job_ready |=> disp_lane_job_valid && $stable(
      disp_lane_job
  ));

  beat_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      integ_lane_beat_valid && !lane_integ_beat_ready |=> integ_lane_beat_valid && $stable(
      integ_lane_beat
  ));

  beat_count_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      integ_lane_beat_valid |-> integ_lane_beat.count <= 7'(BEAT_BYTES));

  // The lane holds its lines the same way
  host_line_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_host_line_valid && !host_lane_line_ready |=> lane_host_line_valid && $stable(
      lane_host_line
  ));

  fill_line_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_pbuf_fill_valid && !pbuf_lane_fill_ready |=> lane_pbuf_fill_valid && $stable(
      lane_pbuf_fill
  ));

  // Error lines carry no data
  host_error_zero_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_host_line_valid && lane_host_line.error |-> lane_host_line.data == '0);

  fill_error_zero_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_pbuf_fill_valid && lane_pbuf_fill.error |-> lane_pbuf_fill.data == '0);

  // Outputs match the job kind, with one host line per job and fill lines in order
  host_kind_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_host_line_valid |-> job_active && job_kind == rga_lzd_pkg::LZD_HOST_READ &&
      !host_line_sent);

  fill_kind_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_pbuf_fill_valid |-> job_active && job_kind == rga_lzd_pkg::LZD_FILL &&
      lane_pbuf_fill.line == next_fill_line);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_line_sent <= 1'b0;
      next_fill_line <= '0;
    end else if (job_load) begin
      host_line_sent <= 1'b0;
      next_fill_line <= job_load_first_line;
    end else begin
      if (lane_host_line_valid && host_lane_line_ready) begin
        host_line_sent <= 1'b1;
      end
      if (lane_pbuf_fill_valid && pbuf_lane_fill_ready) begin
        next_fill_line <= next_fill_line + 1'b1;
      end
    end
  end

  // The entry queue always has room for the push register
  queue_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) decode_queue_push_d1 |-> queue_push_ready);

  // Bits are only consumed once they have arrived, by one stage at a time
  // on each ring
  consume_arrived_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      bit_pos_t'(7'(decode_bits_consume)) <= bits_avail &&
      bit_pos_t'(7'(header_bits_consume)) <= header_avail);

  consume_one_stage_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      header_context == job_context |-> header_bits_consume == '0 || decode_bits_consume == '0);

  // A next job comes only after every beat and final verdict of the current
  // one, so a resend never meets a held next job
  next_after_final_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      next_take |-> job_active && current_final && !next_held);

  header_on_next_ring_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (header_context != job_context) == next_held);

  rewind_without_next_a :
  assert property (@(posedge clk) disable iff (!rst_n) restart_rewind |-> !next_held);

  next_current_final_a :
  assert property (@(posedge clk) disable iff (!rst_n) next_held |-> current_final);

  // A rewind finds every stage drained, and the resend's first beat is taken
  // in the cycle after it
  rewind_quiet_a :
  assert property (@(posedge clk) disable iff (!rst_n) restart_rewind |-> lane_quiet);

  // The restart tests a step's crossing in the next cycle and drops that
  // test on a rewind, so no step may run in a rewind cycle
  rewind_no_step_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      restart_rewind |-> !header_restart_step && !decode_restart_step);

  // A decode held at a segment under correction takes no step until the
  // rewind for its resend
  hold_no_step_a :
  assert property (@(posedge clk) disable iff (!rst_n) decode_hold |-> !decode_restart_step);

  hold_correcting_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      decode_hold |-> job_active && !next_held && (correcting_seen != '0));

  restart_beat_after_rewind_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      integ_lane_beat_valid && lane_integ_beat_ready && integ_lane_beat.restart |->
      $past(
      restart_rewind
  ));

endmodule
