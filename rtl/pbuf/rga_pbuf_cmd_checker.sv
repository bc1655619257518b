// Assertions of the flush and invalidate frame logic, bound into rga_pbuf_cmd
module rga_pbuf_cmd_checker #(
    parameter int unsigned FRAMES = 16,
    parameter int unsigned FRAME_BITS = 4
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  cmd_pbuf_flush_start,
    input logic                  cmd_pbuf_invalidate_start,
    input logic                  pbuf_cmd_flush_busy,
    input logic                  pbuf_cmd_invalidate_busy,
    input logic [    FRAMES-1:0] frame_cmd_drop_ok,
    input logic                  cmd_offer_valid,
    input logic [FRAME_BITS-1:0] cmd_offer_frame,
    input logic                  offer_cmd_taken,
    input logic [    FRAMES-1:0] pending_q,
    input logic [    FRAMES-1:0] owned_q
);

  // One command at a time
  assert property (@(posedge clk) disable iff (!rst_n)
      !(cmd_pbuf_flush_start && cmd_pbuf_invalidate_start));
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_pbuf_flush_start |-> !pbuf_cmd_flush_busy && !pbuf_cmd_invalidate_busy);
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_pbuf_invalidate_start |-> !pbuf_cmd_flush_busy && !pbuf_cmd_invalidate_busy);

  // Busy from the cycle after the start
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_pbuf_flush_start |=> pbuf_cmd_flush_busy);
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_pbuf_invalidate_start |=> pbuf_cmd_invalidate_busy);

  // Drop offers name a clean, idle frame and are taken only while offered
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_offer_valid |-> frame_cmd_drop_ok[cmd_offer_frame]);
  assert property (@(posedge clk) disable iff (!rst_n) offer_cmd_taken |-> cmd_offer_valid);
  assert property (@(posedge clk) disable iff (!rst_n) cmd_offer_valid |-> pbuf_cmd_invalidate_busy);

  // An eviction is owned by the flush only while its frame is marked
  assert property (@(posedge clk) disable iff (!rst_n) (owned_q & ~pending_q) == '0);

endmodule
