// Deflate candidate sizes: page queue room
module rga_enc_huff_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       page_complete,
    input logic       queue_ready,
    input logic [2:0] queue_count
);

  // At most three pages sit between the histograms and the select stage
  queue_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) page_complete |-> queue_ready);

  queue_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= 3'd3);

endmodule
