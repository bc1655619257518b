// Write queue checks
module rga_chan_wq_checker #(
    parameter int unsigned DEPTH = 16,
    parameter int unsigned COUNT_WIDTH = 5
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [COUNT_WIDTH-1:0] total_q,
    input logic [COUNT_WIDTH-1:0] unsent_q,
    input logic [COUNT_WIDTH-1:0] unfetched_q,
    input logic [      DEPTH-1:0] valid_q,
    input logic                   fetch_pending_q,
    input logic                   stage_in_ready,
    input logic                   src_wq_valid,
    input logic                   src_wq_ready,
    input logic                   port_wq_accept
);

  total_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) total_q <= COUNT_WIDTH'(DEPTH));

  counts_ordered_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (unfetched_q <= unsent_q) && (unsent_q <= total_q));

  cam_matches_total_a :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(valid_q) == 32'(total_q));

  stage_never_overrun_a :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_pending_q |-> stage_in_ready);

  full_refuses_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (total_q == COUNT_WIDTH'(DEPTH)) |-> !src_wq_ready);

  accept_needs_entry_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      port_wq_accept |-> (total_q != '0) && (unsent_q != total_q));

  src_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      src_wq_valid && !src_wq_ready |=> src_wq_valid);

endmodule
