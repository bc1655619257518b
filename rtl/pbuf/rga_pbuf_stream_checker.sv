// Eviction stream checks: a line is read only when its FIFO has room
module rga_pbuf_stream_checker #(
    parameter int unsigned STREAMS = 1
) (
    input logic clk,
    input logic rst_n,
    input logic stream_in_valid[STREAMS],
    input logic stream_in_ready[STREAMS]
);

  for (genvar s = 0; s < STREAMS; s++) begin : g_stream
    a_stream_room :
    assert property (@(posedge clk) disable iff (!rst_n) stream_in_valid[s] |-> stream_in_ready[s]);
  end

endmodule
