// Host and register port rules for rga_top's own outputs
module rga_top_port_checker
  import rga_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input axi_id_t s_axi_awid,
    input logic s_axi_awvalid,
    input logic s_axi_awready,
    input logic s_axi_wvalid,
    input logic s_axi_wready,
    input axi_id_t s_axi_arid,
    input logic s_axi_arvalid,
    input logic s_axi_arready,
    input axi_id_t s_axi_bid,
    input logic [1:0] s_axi_bresp,
    input logic s_axi_bvalid,
    input logic s_axi_bready,
    input axi_id_t s_axi_rid,
    input line_data_t s_axi_rdata,
    input logic [1:0] s_axi_rresp,
    input logic s_axi_rlast,
    input logic s_axi_rvalid,
    input logic s_axi_rready,

    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pready,
    input logic [APB_DATA_WIDTH-1:0] apb_prdata,
    input logic apb_pslverr,
    input logic irq
);

  // Quiet in reset
  a_host_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_axi_awready && !s_axi_wready && !s_axi_arready &&
      !s_axi_bvalid && !s_axi_rvalid);
  a_apb_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !apb_pready && !irq);

  // Control outputs known
  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {s_axi_awready, s_axi_wready, s_axi_arready}
  ));
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {s_axi_bvalid, s_axi_rvalid, irq}
  ));

  // B and R hold until taken
  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_bvalid && !s_axi_bready |=>
      s_axi_bvalid && $stable(
      {s_axi_bid, s_axi_bresp}
  ));
  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_rvalid && !s_axi_rready |=>
      s_axi_rvalid && $stable(
      {s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast}
  ));
  a_b_known :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_bvalid |-> !$isunknown(
      {s_axi_bid, s_axi_bresp}
  ));
  a_r_known :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_rvalid |-> !$isunknown(
      {s_axi_rid, s_axi_rresp, s_axi_rlast, s_axi_rdata}
  ));

  // Never EXOKAY
  a_no_exokay :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s_axi_bvalid && s_axi_bresp == RESP_EXOKAY) == 1'b0 &&
      (s_axi_rvalid && s_axi_rresp == RESP_EXOKAY) == 1'b0);

  // APB completes with known data
  a_apb_known :
  assert property (@(posedge clk) disable iff (!rst_n) apb_psel && apb_penable && apb_pready |->
      !$isunknown(
      {apb_prdata, apb_pslverr}
  ));

  // Every response answers an outstanding request of its ID, so no
  // accepted request is answered twice. The testbench's scoreboard checks
  // that each one is answered.
  localparam int unsigned IDS = 1 << AXI_ID_WIDTH;
  localparam int unsigned OUTSTANDING_WIDTH = 10;

  logic [OUTSTANDING_WIDTH-1:0] reads_open_q[IDS];
  logic [OUTSTANDING_WIDTH-1:0] writes_open_q[IDS];
  logic ar_fire;
  logic aw_fire;
  logic r_end;
  logic b_fire;

  assign ar_fire = s_axi_arvalid && s_axi_arready;
  assign aw_fire = s_axi_awvalid && s_axi_awready;
  assign r_end   = s_axi_rvalid && s_axi_rready && s_axi_rlast;
  assign b_fire  = s_axi_bvalid && s_axi_bready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int id = 0; id < IDS; id++) begin
        reads_open_q[id]  <= '0;
        writes_open_q[id] <= '0;
      end
    end else begin
      // Only the entries named this cycle change, so a request and the last
      // response of the same ID in one cycle leave the count as it is
      if (ar_fire && !(r_end && (s_axi_rid == s_axi_arid))) begin
        reads_open_q[s_axi_arid] <= reads_open_q[s_axi_arid] + 1'b1;
      end
      if (r_end && !(ar_fire && (s_axi_rid == s_axi_arid))) begin
        reads_open_q[s_axi_rid] <= reads_open_q[s_axi_rid] - 1'b1;
      end
      if (aw_fire && !(b_fire && (s_axi_bid == s_axi_awid))) begin
        writes_open_q[s_axi_awid] <= writes_open_q[s_axi_awid] + 1'b1;
      end
      if (b_fire && !(aw_fire && (s_axi_bid == s_axi_awid))) begin
        writes_open_q[s_axi_bid] <= writes_open_q[s_axi_bid] - 1'b1;
      end
    end
  end

  a_read_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_rvalid |-> reads_open_q[s_axi_rid] != '0);

  a_write_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_bvalid |-> writes_open_q[s_axi_bid] != '0);

  c_w_before_aw :
  cover property (@(posedge clk) disable iff (!rst_n) s_axi_wvalid && s_axi_wready &&
      !(s_axi_awvalid && s_axi_awready));
  c_ar_and_aw_same_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) s_axi_arvalid && s_axi_arready &&
      s_axi_awvalid && s_axi_awready);

endmodule
