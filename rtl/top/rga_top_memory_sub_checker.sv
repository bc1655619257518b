// Subchannel checks: the integrity input and output hold until taken, park room
module rga_top_memory_sub_checker
  import rga_pkg::*;
  import rga_chan_pkg::*;
  import rga_integ_pkg::*;
  import rga_top_memory_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         link_job_valid,
    input logic         link_job_ready,
    input read_job_t    src_job,
    input logic         link_beat_valid,
    input logic         link_beat_ready,
    input stripe_beat_t src_beat,
    input logic         integ_beat_valid,
    input logic         integ_beat_ready,
    input dec_beat_t    integ_beat,
    input rd_route_t    integ_beat_route,
    input logic         chan_wait,
    input logic         chan_to_park,
    input logic         park_in_ready,
    input logic         chan_park_new,
    input read_job_t    chan_integ_job
);

  // A queued LZ4 job always finds a free job entry in the park buffer, so it
  // never waits at the integrity input for its decoder
  park_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) !chan_wait);

  // Only a read that the dispatcher queued, and so holds room for, is parked,
  // and its stripes always find that room
  park_queued_a :
  assert property (@(posedge clk) disable iff (!rst_n) chan_park_new |-> chan_integ_job.queued);

  park_stripe_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) chan_to_park |-> park_in_ready);

  rga_chan_hold_checker #(
      .WIDTH($bits(read_job_t))
  ) link_job_hold (
      .clk(clk),
      .rst_n(rst_n),
      .valid(link_job_valid),
      .ready(link_job_ready),
      .payload(src_job)
  );

  rga_chan_hold_checker #(
      .WIDTH($bits(stripe_beat_t))
  ) link_beat_hold (
      .clk(clk),
      .rst_n(rst_n),
      .valid(link_beat_valid),
      .ready(link_beat_ready),
      .payload(src_beat)
  );

  rga_chan_hold_checker #(
      .WIDTH($bits(dec_beat_t) + $bits(rd_route_t))
  ) integ_beat_hold (
      .clk(clk),
      .rst_n(rst_n),
      .valid(integ_beat_valid),
      .ready(integ_beat_ready),
      .payload({integ_beat, integ_beat_route})
  );

endmodule
