// Return ring checks
module rga_chan_ring_checker #(
    parameter int unsigned SLOTS = 16,
    parameter int unsigned SLOT_WIDTH = 4,
    parameter int unsigned COUNT_WIDTH = 5
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   arb_ring_take,
    input logic                   ring_arb_slot_free,
    input logic                   port_ring_rsp_valid,
    input logic [ SLOT_WIDTH-1:0] port_ring_rsp_slot,
    input logic [ SLOT_WIDTH-1:0] read_q,
    input logic [COUNT_WIDTH-1:0] used_q,
    input logic [      SLOTS-1:0] arrived_q,
    input logic                   read_pending_q,
    input logic                   out_in_ready,
    input logic                   ram_read,
    input logic                   job_out_valid,
    input logic                   ring_out_valid,
    input logic                   ring_out_ready,
    input logic [            1:0] ring_out_flags
);

  logic [SLOT_WIDTH-1:0] rsp_offset;

  assign rsp_offset = port_ring_rsp_slot - read_q;

  take_needs_credit_a :
  assert property (@(posedge clk) disable iff (!rst_n) arb_ring_take |-> ring_arb_slot_free);

  used_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) used_q <= COUNT_WIDTH'(SLOTS));

  // A response must land in a slot that is taken and still empty
  rsp_to_taken_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      port_ring_rsp_valid |-> ({1'b0, rsp_offset} < used_q) && !arrived_q[port_ring_rsp_slot]);

  out_never_overrun_a :
  assert property (@(posedge clk) disable iff (!rst_n) read_pending_q |-> out_in_ready);

  read_has_job_a :
  assert property (@(posedge clk) disable iff (!rst_n) ram_read |-> job_out_valid);

  out_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ring_out_valid && !ring_out_ready |=> ring_out_valid && $stable(
      ring_out_flags
  ));

endmodule
