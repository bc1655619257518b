// Valid held and payload stable until ready, on one valid/ready handshake.
// The previous cycle is kept in our own flops instead of $past or $stable,
// because Verilator 5.052 shares one sampled past value between the
// iterations of a generate loop and between bound checker instances, so
// those forms compare one port's payload against another port's.
module rga_chan_hold_checker #(
    parameter int unsigned WIDTH = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             valid,
    input logic             ready,
    input logic [WIDTH-1:0] payload
);

  logic held_q;
  logic [WIDTH-1:0] payload_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 1'b0;
    end else begin
      held_q <= valid && !ready;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      payload_q <= '0;
    end else if (valid && !ready) begin
      payload_q <= payload;
    end
  end

  held_a :
  assert property (@(posedge clk) disable iff (!rst_n) held_q |-> valid && (payload == payload_q));

endmodule
