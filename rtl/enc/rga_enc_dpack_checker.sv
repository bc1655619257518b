// Deflate packer: item credits and queue room
module rga_enc_dpack_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       dcode_pack_valid,
    input logic [4:0] item_count_q,
    input logic [4:0] credit_q,
    input logic [2:0] chunk_count,
    input logic       seed_push,
    input logic       seed_push_ready,
    input logic       info_push_ready,
    input logic       hword_push,
    input logic       hword_push_ready,
    input logic [3:0] body_count
);

  // Every item arrives against a credit, so it always finds a place
  item_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) dcode_pack_valid |-> (item_count_q < 5'd16));

  credit_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) (credit_q + item_count_q) <= 5'd16);

  chunk_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) chunk_count <= 3'd4);

  seed_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) seed_push |-> seed_push_ready && info_push_ready);

  hword_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) hword_push |-> hword_push_ready);

  body_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) body_count <= 4'd8);

endmodule
