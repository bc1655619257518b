// A registered crossbar slot hands beats to its decoder only for the open job
// and keeps each verdict behind the beats that came before it
module rga_top_memory_xbar_slot_checker
  import rga_pkg::*;
  import rga_top_memory_pkg::*;
#(
    parameter int unsigned BEATS_HELD       = 2,
    parameter int unsigned BEAT_COUNT_WIDTH = 4
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        jobs_slot_open,
    input logic                        slot_dec_beat_valid,
    input logic                        dec_slot_beat_ready,
    input logic                        xbar_slot_verdict_valid,
    input logic                        verdict_in_ready,
    input logic                        verdict_head_valid,
    input logic [BEAT_COUNT_WIDTH-1:0] beats_ahead
);

  localparam int unsigned VERDICT_OVERRUN = 4;

  beat_in_job_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_dec_beat_valid && dec_slot_beat_ready |-> jobs_slot_open);

  // Verdicts have no ready, so the queue must never be full when one comes
  verdict_room_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      xbar_slot_verdict_valid |-> verdict_in_ready);

  // The beat stage holds BEATS_HELD beats, and the count runs at most a few
  // beats past a waiting head
  beats_ahead_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_head_valid |-> (beats_ahead <= BEAT_COUNT_WIDTH'(BEATS_HELD)) ||
      (beats_ahead >= BEAT_COUNT_WIDTH'(2 ** BEAT_COUNT_WIDTH - VERDICT_OVERRUN)));

endmodule
