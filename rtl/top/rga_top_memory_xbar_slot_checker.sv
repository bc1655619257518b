// A registered crossbar slot hands beats to its decoder only for the open job
module rga_top_memory_xbar_slot_checker
  import rga_pkg::*;
  import rga_top_memory_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic jobs_slot_open,
    input logic slot_dec_beat_valid,
    input logic dec_slot_beat_ready
);

  beat_in_job_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_dec_beat_valid && dec_slot_beat_ready |-> jobs_slot_open);

endmodule
