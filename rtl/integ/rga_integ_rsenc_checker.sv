// RS encoder pipeline handshake checks
module rga_integ_rsenc_checker (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_ready,
    input logic out_valid,
    input logic out_ready,
    input logic valid_s0,
    input logic valid_s1
);

  logic [1:0] in_flight;

  assign in_flight = 2'(valid_s0) + 2'(valid_s1) + 2'(out_valid);

  out_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid);

  // A full pipeline refuses, an empty one always accepts
  full_refuses_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_flight == 2'd3 && !out_ready |-> !in_ready);

  empty_accepts_a :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight == 2'd0 |-> in_ready);

  input_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready |=> in_valid);

endmodule
