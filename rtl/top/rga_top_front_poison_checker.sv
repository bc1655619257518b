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

  // A looked-up request always finds the holding register free
  a_hold_free :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_valid_q |-> !poison_haz_valid);

  // The memory side's request is taken when the hazard table places it, and
  // it stays offered until then
  a_taken_when_placed :
  assert property (@(posedge clk) disable iff (!rst_n)
      poison_mem_ready |-> mem_poison_valid && poison_haz_valid && haz_poison_ready);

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
