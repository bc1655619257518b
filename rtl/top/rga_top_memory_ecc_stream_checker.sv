// Error-path stream FIFOs never refuse a push
module rga_top_memory_ecc_stream_checker (
    input logic clk,
    input logic rst_n,
    input logic gather_valid_q,
    input logic codeword_in_ready,
    input logic resend_valid_q,
    input logic resend_in_ready
);

  // The gather and the resend read a word only while their FIFO's count,
  // with the word in flight, leaves room for it
  codeword_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) gather_valid_q |-> codeword_in_ready);

  resend_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) resend_valid_q |-> resend_in_ready);

endmodule
