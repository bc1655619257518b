// Raw builder checks: whole-line beats, requested line inside the job, output and ring room, resends
module rga_top_memory_raw_checker
  import rga_pkg::*;
  import rga_top_memory_pkg::*;
#(
    localparam int unsigned MASK_BEAT_BYTES = 8
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           beat_take,
    input dec_beat_t                      integ_raw_beat,
    input logic                           out_in_valid,
    input logic                           out_in_ready,
    input logic                           release_valid,
    input logic                           release_host,
    input logic                           release_closed,
    input logic      [  RAW_LINE_WIDTH:0] release_written,
    input logic      [  RAW_LINE_WIDTH:0] release_end,
    input logic      [RAW_LINE_WIDTH+1:0] used,
    input logic                           resend_start,
    input logic                           resend_found,
    input logic                           resend_due,
    input logic                           resend_open,
    input logic                           resend_same
);

  // Raw segments are whole lines, so integrity sends whole-line beats. The
  // one exception is a line-poison mask, a job of one 8-byte beat.
  whole_line_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_take |-> (integ_raw_beat.count == 7'(LINE_BYTES)) ||
      ((integ_raw_beat.count == 7'(MASK_BEAT_BYTES)) && integ_raw_beat.chunk_last));

  out_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) out_in_valid |-> out_in_ready);

  host_line_inside_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_valid && release_host && release_closed |-> (release_end <= release_written));

  // The ring holds two jobs of at most one chunk each
  ring_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) used <= (RAW_LINE_WIDTH + 2)'(2 * RAW_LINES));

  // A resend finds the slot of its job, which is waiting for it
  resend_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n) resend_start |-> resend_found && resend_due);

  // Integrity sends one job at a time, so every beat of an open resend
  // belongs to the resent job
  resend_whole_a :
  assert property (@(posedge clk) disable iff (!rst_n) resend_open && beat_take |-> resend_same);

endmodule
