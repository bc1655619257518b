// Deflate serializer at the encoder level: output order queue, credits and
// table readiness of the scan
module rga_enc_deflate_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       order_push,
    input logic       order_push_ready,
    input logic [2:0] order_count,
    input logic       deflate_issue,
    input logic       deflate_chunk_issue,
    input logic       pack_top_room,
    input logic       flow_scan_table_ready
);

  // At most one page per buffer slot waits for its output
  order_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) order_push |-> order_push_ready);

  order_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) order_count <= 3'd4);

  issue_credit_a :
  assert property (@(posedge clk) disable iff (!rst_n) deflate_issue |-> pack_top_room);

  chunk_table_a :
  assert property (@(posedge clk) disable iff (!rst_n) deflate_chunk_issue |-> flow_scan_table_ready);

endmodule
