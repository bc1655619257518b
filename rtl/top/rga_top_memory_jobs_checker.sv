// Ticket checks: a job takes a free ticket, and only a ticket in use comes back
module rga_top_memory_jobs_checker
  import rga_top_memory_pkg::*;
#(
    parameter int unsigned LZ4_SLOTS = 2
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       front_mem_read_valid,
    input logic                       mem_front_read_ready,
    input ticket_mask_t               free_q,
    input ticket_mask_t               release_mask,
    input logic                       next_valid_q,
    input ticket_t                    next_q,
    input logic                       disp_xbar_lz4_valid,
    input rga_chan_pkg::disp_assign_t disp_xbar_lz4,
    input logic                       lzd_next_valid_q    [LZ4_SLOTS]
);

  localparam int unsigned LZ4_INDEX_WIDTH = (LZ4_SLOTS > 1) ? $clog2(LZ4_SLOTS) : 1;

  // A decoder holds its open job and at most one waiting behind it
  no_third_job_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      disp_xbar_lz4_valid |-> !lzd_next_valid_q[LZ4_INDEX_WIDTH'(disp_xbar_lz4.decoder)]);

  accept_free_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      front_mem_read_valid && mem_front_read_ready |-> next_valid_q && free_q[next_q]);

  release_used_a :
  assert property (@(posedge clk) disable iff (!rst_n) (release_mask & free_q) == '0);

  next_is_free_a :
  assert property (@(posedge clk) disable iff (!rst_n) next_valid_q |-> free_q[next_q]);

endmodule
