// Ticket checks: a job takes a free ticket, and only a ticket in use comes back
module rga_top_memory_jobs_checker
  import rga_top_memory_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         front_mem_read_valid,
    input logic         mem_front_read_ready,
    input ticket_mask_t free_q,
    input ticket_mask_t release_mask,
    input logic         next_valid_q,
    input ticket_t      next_q
);

  accept_free_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      front_mem_read_valid && mem_front_read_ready |-> next_valid_q && free_q[next_q]);

  release_used_a :
  assert property (@(posedge clk) disable iff (!rst_n) (release_mask & free_q) == '0);

  next_is_free_a :
  assert property (@(posedge clk) disable iff (!rst_n) next_valid_q |-> free_q[next_q]);

endmodule
