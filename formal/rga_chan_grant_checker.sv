// Host reads of rga_chan granted within one write batch, bound to the arbiter
module rga_chan_grant_checker
  import rga_chan_pkg::*;
#(
    localparam int unsigned BATCH_WIDTH = $clog2(WQ_BATCH),
    localparam int unsigned WAIT_WIDTH  = BATCH_WIDTH + 2
) (
    input logic                              clk,
    input logic                              rst_n,
    input chan_arb_state_e                   arb_state_q,
    input logic            [BATCH_WIDTH-1:0] batch_q,
    input logic                              cmd_room,
    input logic                              err_ok,
    input logic                              meta_ok,
    input logic                              host_ok,
    input logic                              grant_host
);

  // Cycles a ready host read has been passed over while the port had room
  // and no error-path or meta read was ready. Any other cycle ends the run.
  logic [WAIT_WIDTH-1:0] host_wait_q;
  logic host_passed;

  assign host_passed = host_ok && cmd_room && !err_ok && !meta_ok && !grant_host;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_wait_q <= '0;
    end else if (!host_passed) begin
      host_wait_q <= '0;
    end else if (host_wait_q != '1) begin
      host_wait_q <= host_wait_q + 1'b1;
    end
  end

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  always_comb begin
    if (rst_n) begin
      host_grant_bounded_a : assert (host_wait_q <= WAIT_WIDTH'(WQ_BATCH));
      host_wait_in_batch_a :
      assert ((arb_state_q != ARB_DRAIN) || (host_wait_q <= WAIT_WIDTH'(batch_q)));
      host_full_wait_c : cover (host_wait_q == WAIT_WIDTH'(WQ_BATCH));
    end
  end
`else
  host_grant_bounded_a :
  assert property (@(posedge clk) disable iff (!rst_n) host_wait_q <= WAIT_WIDTH'(WQ_BATCH));

  host_wait_in_batch_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      arb_state_q == ARB_DRAIN |-> host_wait_q <= WAIT_WIDTH'(batch_q));
`endif

endmodule
