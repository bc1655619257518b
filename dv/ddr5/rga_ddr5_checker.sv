// Stripe port protocol checks, bound to the DDR5 model
module rga_ddr5_checker
  import rga_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic stripe_cmd_valid,
    input logic stripe_cmd_ready,
    input stripe_cmd_t stripe_cmd,
    input logic stripe_rsp_valid,
    input stripe_rsp_t stripe_rsp,
    input int unsigned latency_cycles
);

  localparam int unsigned TAGS = 1 << STRIPE_TAG_WIDTH;
  localparam int unsigned BUS_WINDOW = 9;

  logic read_accept;
  logic [TAGS-1:0] tag_outstanding_q;
  longint unsigned tag_accept_cycle_q[TAGS];
  int unsigned tag_latency_q[TAGS];
  longint unsigned cycle_q;
  logic [BUS_WINDOW-2:0] rsp_history_q;

  assign read_accept = stripe_cmd_valid && stripe_cmd_ready && stripe_cmd.op == STRIPE_READ;

  // Outstanding reads by tag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_outstanding_q <= '0;
      cycle_q <= '0;
      rsp_history_q <= '0;
    end else begin
      cycle_q <= cycle_q + 1;
      rsp_history_q <= {rsp_history_q[BUS_WINDOW-3:0], stripe_rsp_valid};
      if (stripe_rsp_valid) tag_outstanding_q[stripe_rsp.tag] <= 1'b0;
      if (read_accept) begin
        tag_outstanding_q[stripe_cmd.tag] <= 1'b1;
        tag_accept_cycle_q[stripe_cmd.tag] <= cycle_q;
        tag_latency_q[stripe_cmd.tag] <= latency_cycles;
      end
    end
  end

  // Nothing moves in reset
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !stripe_cmd_ready && !stripe_rsp_valid);

  // Control known
  a_cmd_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(stripe_cmd_valid));
  a_cmd_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(stripe_cmd_ready));
  a_rsp_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(stripe_rsp_valid));
  a_cmd_known :
  assert property (@(posedge clk) disable iff (!rst_n) stripe_cmd_valid |-> !$isunknown(
      stripe_cmd
  ));
  a_rsp_tag_known :
  assert property (@(posedge clk) disable iff (!rst_n) stripe_rsp_valid |-> !$isunknown(
      stripe_rsp.tag
  ));

  // A read tag is free again only after its response
  a_read_tag_unique :
  assert property (@(posedge clk) disable iff (!rst_n) read_accept |->
      !tag_outstanding_q[stripe_cmd.tag]);

  // Every response answers an outstanding read, no earlier than the latency
  // in force when the read was accepted, because the model schedules each
  // read with that latency and a test may change it with reads outstanding
  a_rsp_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) stripe_rsp_valid |->
      tag_outstanding_q[stripe_rsp.tag]);
  a_rsp_latency :
  assert property (@(posedge clk) disable iff (!rst_n) stripe_rsp_valid |->
      cycle_q - tag_accept_cycle_q[stripe_rsp.tag] >= longint'(tag_latency_q[stripe_rsp.tag]));

  // At most 8 response beats in any 9 cycles
  a_rsp_rate :
  assert property (@(posedge clk) disable iff (!rst_n) stripe_rsp_valid |-> $countones(
      rsp_history_q
  ) < BUS_WINDOW - 1);

  c_read_accept :
  cover property (@(posedge clk) disable iff (!rst_n) read_accept);
  c_write_accept :
  cover property (@(posedge clk) disable iff (!rst_n) stripe_cmd_valid && stripe_cmd_ready &&
      stripe_cmd.op == STRIPE_WRITE);
  c_rsp_with_accept :
  cover property (@(posedge clk) disable iff (!rst_n) stripe_rsp_valid && read_accept);

endmodule
