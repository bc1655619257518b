// Histogram copy finishes before its bank closes again
module rga_lzc_hist_checker (
    input logic clk,
    input logic rst_n,
    input logic block_close,
    input logic drain_valid
);

  copy_done_before_close_a :
  assert property (@(posedge clk) disable iff (!rst_n) block_close |-> !drain_valid);

endmodule
