// Per-ID order checks: only complete list heads are issued
module rga_host_order_checker #(
    parameter int unsigned TRACKERS = 256,
    parameter int unsigned INDEX_WIDTH = 8
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [   TRACKERS-1:0] pending_q,
    input logic [   TRACKERS-1:0] head_q,
    input logic [   TRACKERS-1:0] complete_q,
    input logic                   alloc_order_valid,
    input logic [INDEX_WIDTH-1:0] alloc_order_index,
    input logic                   order_resp_valid,
    input logic [INDEX_WIDTH-1:0] order_resp_index,
    input logic                   resp_order_enable
);

  alloc_free_tracker_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_order_valid |-> !pending_q[alloc_order_index]);

  issue_ready_head_a :
  assert property (@(posedge clk) disable iff (!rst_n) order_resp_valid |->
      pending_q[order_resp_index] && head_q[order_resp_index] && complete_q[order_resp_index]);

  issue_enabled_a :
  assert property (@(posedge clk) disable iff (!rst_n) order_resp_valid |-> resp_order_enable);

  head_only_pending_a :
  assert property (@(posedge clk) disable iff (!rst_n) (head_q & ~pending_q) == '0);

endmodule
