// Poison request assertions, bound into rga_top_front_poison
module rga_top_front_poison_checker
  import rga_host_hazard_pkg::*;
  import rga_top_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            mem_poison_valid,
    input logic            poison_mem_ready,
    input top_poison_t     mem_poison,
    input logic            lookup_valid_q,
    input logic            keep_q,
    input logic            queue_ready,
    input logic            poison_haz_valid,
    input logic            haz_poison_ready,
    input haz_poison_req_t poison_haz
);

  // Hazard port handshake
  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      poison_haz_valid && !haz_poison_ready |=> poison_haz_valid && $stable(
      poison_haz
  ));

  // The memory side's request is taken in the cycle after its lookup
  // starts and never waits for the hazard table, so an error path cannot
  // stall behind a request that waits for its page's eviction
  a_taken_after_lookup :
  assert property (@(posedge clk) disable iff (!rst_n)
      poison_mem_ready == (mem_poison_valid && lookup_valid_q));

  // Every kept request belongs to an unanswered read of its own tag, so the
  // queue always has room
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) keep_q |-> queue_ready);

  // Every placed request hands over its reader
  a_reader_handed :
  assert property (@(posedge clk) disable iff (!rst_n)
      poison_haz_valid |-> poison_haz.reader_valid);

  rga_chan_hold_checker #(
      .WIDTH($bits(top_poison_t))
  ) mem_request_held (
      .clk(clk),
      .rst_n(rst_n),
      .valid(mem_poison_valid),
      .ready(poison_mem_ready),
      .payload(mem_poison)
  );

endmodule
