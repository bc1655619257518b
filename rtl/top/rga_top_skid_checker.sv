// Register slice checks: both sides hold until taken, and the skid entry
// fills only behind a stalled output
module rga_top_skid_checker #(
    parameter int unsigned WIDTH = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic             main_valid_q,
    input logic             skid_valid_q
);

  rga_chan_hold_checker #(
      .WIDTH(WIDTH)
  ) in_hold (
      .clk(clk),
      .rst_n(rst_n),
      .valid(in_valid),
      .ready(in_ready),
      .payload(in_data)
  );

  rga_chan_hold_checker #(
      .WIDTH(WIDTH)
  ) out_hold (
      .clk(clk),
      .rst_n(rst_n),
      .valid(out_valid),
      .ready(out_ready),
      .payload(out_data)
  );

  skid_behind_main_a :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid_q |-> main_valid_q);

endmodule
