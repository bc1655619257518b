// Read-side credit, report and verdict invariants
module rga_integ_rd_checker
  import rga_pkg::*;
  import rga_integ_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               chan_integ_beat_valid,
    input logic               beat_fifo_in_ready,
    input logic               job_pop,
    input rd_job_prep_t       job,
    input logic               ecc_push,
    input logic               ecc_fifo_in_ready,
    input logic               status_push,
    input logic               status_fifo_in_ready,
    input logic               check_valid,
    input logic               verdict_fifo_in_ready,
    input logic               integ_dec_beat_valid,
    input logic               integ_dec_beat_ready,
    input dec_beat_t          integ_dec_beat,
    input logic               integ_chan_ecc_valid,
    input logic               integ_chan_ecc_ready,
    input ecc_fetch_t         integ_chan_ecc,
    input logic               integ_dispatch_status_valid,
    input logic               integ_dispatch_status_ready,
    input logic               beat_pop,
    input stripe_beat_t       beat,
    input logic               unit_phase,
    input logic               piece_job_end,
    input logic         [3:0] units_open_q,
    input logic               ecc_take,
    input logic               check_pass,
    input logic               check_resend,
    input logic         [3:0] ecc_room_q,
    input logic         [3:0] ecc_fifo_count,
    input logic         [1:0] check_out_valid,
    input logic               second_take,
    input logic               first_seg_end,
    input logic               first_has_data
);

  localparam int unsigned CHECK_WIDTH = 4;

  logic [CHECK_WIDTH-1:0] units_checking_q;

  // A beat offered and refused stays offered
  beat_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      chan_integ_beat_valid && !beat_fifo_in_ready |=> chan_integ_beat_valid);

  // Report queues are sized by the job and unit limits
  ecc_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) ecc_push |-> ecc_fifo_in_ready);

  status_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) status_push |-> status_fifo_in_ready);

  verdict_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) check_valid |-> verdict_fifo_in_ready);

  units_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) units_open_q <= 4'(RD_VERDICT_DEPTH));

  // One ECC request per failing segment, and the slots cover every unit in
  // the check and every request queued
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      units_checking_q <= '0;
    end else if (ecc_take != check_valid) begin
      units_checking_q <= ecc_take ? units_checking_q + 1'b1 : units_checking_q - 1'b1;
    end
  end

  // A resent job's failures are final and fetch nothing
  ecc_per_failure_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ecc_push == (check_valid && !check_pass && !check_resend));

  ecc_slots_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(ecc_room_q) + 32'(units_checking_q) + 32'(ecc_fifo_count) == RD_ECC_DEPTH);

  // Every job carries data and ends where its stripes end
  job_has_data_a :
  assert property (@(posedge clk) disable iff (!rst_n) job_pop |-> job.chunk_rest != '0);

  job_not_short_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      unit_phase && beat_pop && beat.last |-> piece_job_end);

  // Units alternate between the two checks and end one a cycle
  one_unit_end_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(&check_out_valid));

  second_after_end_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      second_take |-> !first_has_data || first_seg_end);

  // Outputs hold until taken
  dec_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      integ_dec_beat_valid && !integ_dec_beat_ready |=>
      integ_dec_beat_valid && $stable(
      integ_dec_beat
  ));

  dec_count_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      integ_dec_beat_valid |-> integ_dec_beat.count != '0 &&
      integ_dec_beat.count <= 7'(DEC_BUS_BYTES));

  ecc_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      integ_chan_ecc_valid && !integ_chan_ecc_ready |=>
      integ_chan_ecc_valid && $stable(
      integ_chan_ecc
  ));

  status_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      integ_dispatch_status_valid && !integ_dispatch_status_ready |=> integ_dispatch_status_valid);

endmodule
