// Return-side checks: whole jobs on the integrity output, single-beat
// map and free-list responses
module rga_chan_return_checker
  import rga_pkg::*;
  import rga_chan_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         chan_integ_valid,
    input logic         chan_integ_ready,
    input stripe_beat_t chan_integ_beat,
    input read_job_t    chan_integ_job,
    input chan_merge_e  merge_q,
    input chan_merge_e  merge_sel,
    input logic         host_out_valid,
    input logic         host_busy,
    input logic         bulk_out_whole,
    input logic         bulk_slot_free,
    input logic         meta_out_valid,
    input stripe_beat_t meta_out_beat,
    input logic         stripe_rsp_valid,
    input stripe_rsp_t  stripe_rsp
);

  logic mid_job_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mid_job_q <= 1'b0;
    end else if (chan_integ_valid && chan_integ_ready) begin
      mid_job_q <= !chan_integ_beat.last;
    end
  end

  integ_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      chan_integ_valid && !chan_integ_ready |=> chan_integ_valid && $stable(
      chan_integ_beat
  ) && $stable(
      chan_integ_job
  ));

  integ_job_starts_first_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      chan_integ_valid && !mid_job_q |-> chan_integ_beat.first);

  integ_job_continues_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      chan_integ_valid && mid_job_q |-> !chan_integ_beat.first && (merge_sel == merge_q));

  // A bulk job taken whole leaves without a gap, which shows that every
  // beat of it had arrived
  logic whole_bulk_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      whole_bulk_q <= 1'b0;
    end else if (chan_integ_valid && chan_integ_ready) begin
      whole_bulk_q <= chan_integ_beat.last ? 1'b0 :
          (chan_integ_beat.first ? (merge_sel == MERGE_BULK) && bulk_out_whole : whole_bulk_q);
    end
  end

  whole_bulk_streams_a :
  assert property (@(posedge clk) disable iff (!rst_n) whole_bulk_q |-> chan_integ_valid);

  // Merge choices at a job boundary
  host_beat_taken_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (merge_q == MERGE_IDLE) && host_out_valid |-> merge_sel != MERGE_IDLE);

  host_first_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (merge_q == MERGE_IDLE) && host_out_valid && bulk_slot_free |-> merge_sel == MERGE_HOST);

  partial_bulk_in_host_gap_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (merge_q == MERGE_IDLE) && (merge_sel == MERGE_BULK) |->
      bulk_out_whole || !bulk_slot_free || !host_busy);

  meta_single_beat_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      meta_out_valid |-> meta_out_beat.first && meta_out_beat.last);

  rsp_tag_known_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      stripe_rsp_valid |-> stripe_rsp.tag < stripe_tag_t'(RING_TAGS));

endmodule
