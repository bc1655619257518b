// Commit hold: one entry per last-stripe done, no push into a full hold
module rga_top_compress_hold_checker
  import rga_top_compress_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  hold_enc_room,
    input logic                  enc_hold_push,
    input logic [HOLD_DEPTH-1:0] entry_hit,
    input logic [HOLD_DEPTH-1:0] entry_done_q,
    input logic [HOLD_DEPTH-1:0] entry_valid_q
);

  push_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) enc_hold_push |-> hold_enc_room);

  hit_once_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(entry_hit));

  hit_open_entry_a :
  assert property (@(posedge clk) disable iff (!rst_n) (entry_hit & entry_done_q) == '0);

  done_valid_a :
  assert property (@(posedge clk) disable iff (!rst_n) (entry_done_q & ~entry_valid_q) == '0);

endmodule
