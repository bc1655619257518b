// Serializer packing, output queues and header order
module rga_enc_serial_checker
  import rga_pkg::*;
  import rga_enc_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          pack_ring_valid,
    input logic                          scan_enable,
    input logic [PACKET_COUNT_WIDTH-1:0] pack_ring_count,
    input logic [                   2:0] head_count,
    input logic [                   1:0] beat_count,
    input logic                          enc_integ_chunk_valid,
    input logic                          head_sent_q
);

  // Serializer packing
  packet_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      pack_ring_valid && scan_enable |-> (pack_ring_count <= PACKET_COUNT_WIDTH'(PACKET_BYTES)));

  queues_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) (head_count <= 3'd4) && (beat_count <= 2'd2));

  beat_after_head_a :
  assert property (@(posedge clk) disable iff (!rst_n) enc_integ_chunk_valid |-> head_sent_q);

endmodule
