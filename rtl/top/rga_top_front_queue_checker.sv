// Queue assertions of the front-end cluster, bound into its queues
module rga_top_front_queue_checker #(
    parameter int unsigned DEPTH = 8,
    parameter int unsigned COUNT_WIDTH = 4
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   push,
    input logic                   pop,
    input logic [COUNT_WIDTH-1:0] count,
    input logic                   head_valid,
    input logic                   head_ready
);

  // Producers are credited, so a push never meets a full queue
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      push |-> (count < COUNT_WIDTH'(DEPTH)) || pop);

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> (count != '0));

  a_head_room :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid |-> head_ready);

endmodule
