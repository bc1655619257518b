// Assertions of the map-cache set scan, bound into rga_map_scan
module rga_map_scan_checker (
    input logic clk,
    input logic rst_n,
    input logic top_scan_start,
    input logic scan_top_busy,
    input logic scan_map_valid,
    input logic map_scan_go,
    input logic map_scan_again,
    input logic retry_room
);

  // Starts only while idle, and busy from the next cycle
  assert property (@(posedge clk) disable iff (!rst_n) top_scan_start |-> !scan_top_busy);
  assert property (@(posedge clk) disable iff (!rst_n) top_scan_start |=> scan_top_busy);

  // Ops go only when offered, and the retry queue never overflows
  assert property (@(posedge clk) disable iff (!rst_n) map_scan_go |-> scan_map_valid);
  assert property (@(posedge clk) disable iff (!rst_n) map_scan_again |-> retry_room);
  assert property (@(posedge clk) disable iff (!rst_n) scan_map_valid |-> scan_top_busy);

endmodule
