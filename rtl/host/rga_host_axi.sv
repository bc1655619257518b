// AXI4 slave front end of rga_host: read and write trackers, per-ID response
// order, the read-data and write-data buffers, and the ordered request
// streams toward the hazard table
module rga_host_axi
  import rga_pkg::*;
  import rga_host_pkg::*;
#(
    parameter rga_cfg_t CFG = CFG_DEFAULT,
    localparam int unsigned ADDR_WIDTH = CFG.host_addr_width
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   top_host_open,
    input  capacity_t                              csr_host_open_pages,
    input  axi_id_t                                s_axi_awid,
    input  logic             [     ADDR_WIDTH-1:0] s_axi_awaddr,
    input  axi_len_t                               s_axi_awlen,
    input  logic             [ AXI_SIZE_WIDTH-1:0] s_axi_awsize,
    input  logic             [AXI_BURST_WIDTH-1:0] s_axi_awburst,
    input  logic                                   s_axi_awlock,
    input  logic             [                3:0] s_axi_awcache,
    input  logic             [                2:0] s_axi_awprot,
    input  logic             [                3:0] s_axi_awqos,
    input  logic                                   s_axi_awvalid,
    output logic                                   s_axi_awready,
    input  line_data_t                             s_axi_wdata,
    input  line_mask_t                             s_axi_wstrb,
    input  logic                                   s_axi_wlast,
    input  logic                                   s_axi_wvalid,
    output logic                                   s_axi_wready,
    output axi_id_t                                s_axi_bid,
    output logic             [                1:0] s_axi_bresp,
    output logic                                   s_axi_bvalid,
    input  logic                                   s_axi_bready,
    input  axi_id_t                                s_axi_arid,
    input  logic             [     ADDR_WIDTH-1:0] s_axi_araddr,
    input  axi_len_t                               s_axi_arlen,
    input  logic             [ AXI_SIZE_WIDTH-1:0] s_axi_arsize,
    input  logic             [AXI_BURST_WIDTH-1:0] s_axi_arburst,
    input  logic                                   s_axi_arlock,
    input  logic             [                3:0] s_axi_arcache,
    input  logic             [                2:0] s_axi_arprot,
    input  logic             [                3:0] s_axi_arqos,
    input  logic                                   s_axi_arvalid,
    output logic                                   s_axi_arready,
    output axi_id_t                                s_axi_rid,
    output line_data_t                             s_axi_rdata,
    output logic             [                1:0] s_axi_rresp,
    output logic                                   s_axi_rlast,
    output logic                                   s_axi_rvalid,
    input  logic                                   s_axi_rready,
    output logic                                   host_haz_read_valid,
    input  logic                                   haz_host_read_ready,
    output host_read_req_t                         host_haz_read,
    output logic                                   host_haz_write_valid,
    input  logic                                   haz_host_write_ready,
    output host_write_req_t                        host_haz_write,
    input  logic                                   haz_host_frame_valid,
    input  host_read_frame_t                       haz_host_frame,
    input  logic                                   haz_host_resolve_valid,
    input  read_tag_t                              haz_host_resolve_tag,
    input  logic                                   dec_host_line_valid,
    input  dec_line_t                              dec_host_line,
    input  logic                                   pbuf_host_wbuf_read,
    input  write_tag_t                             pbuf_host_wbuf_tag,
    output line_data_t                             host_pbuf_wbuf_data,
    input  logic                                   pbuf_host_done_valid,
    input  host_write_done_t                       pbuf_host_done,
    output logic                                   host_top_busy
);

  localparam int unsigned READ_COUNT_WIDTH = $clog2(READ_TRACKERS + 1);
  localparam int unsigned WRITE_COUNT_WIDTH = $clog2(WRITE_TRACKERS + 1);

  write_seq_t wr_rd_seq;
  logic rd_wr_wait_valid;
  write_seq_t rd_wr_wait_seq;
  logic [READ_COUNT_WIDTH-1:0] read_outstanding;
  logic [WRITE_COUNT_WIDTH-1:0] write_outstanding;
  logic write_partial;

  rga_host_rd #(
      .CFG(CFG)
  ) rd (
      .clk(clk),
      .rst_n(rst_n),
      .host_rd_open(top_host_open),
      .csr_host_open_pages(csr_host_open_pages),
      .s_axi_arid(s_axi_arid),
      .s_axi_araddr(s_axi_araddr),
      .s_axi_arlen(s_axi_arlen),
      .s_axi_arsize(s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid(s_axi_rid),
      .s_axi_rdata(s_axi_rdata),
      .s_axi_rresp(s_axi_rresp),
      .s_axi_rlast(s_axi_rlast),
      .s_axi_rvalid(s_axi_rvalid),
      .s_axi_rready(s_axi_rready),
      .host_haz_read_valid(host_haz_read_valid),
      .haz_host_read_ready(haz_host_read_ready),
      .host_haz_read(host_haz_read),
      .haz_host_frame_valid(haz_host_frame_valid),
      .haz_host_frame(haz_host_frame),
      .haz_host_resolve_valid(haz_host_resolve_valid),
      .haz_host_resolve_tag(haz_host_resolve_tag),
      .dec_host_line_valid(dec_host_line_valid),
      .dec_host_line(dec_host_line),
      .wr_rd_seq(wr_rd_seq),
      .rd_wr_wait_valid(rd_wr_wait_valid),
      .rd_wr_wait_seq(rd_wr_wait_seq),
      .rd_host_outstanding(read_outstanding)
  );

  rga_host_wr #(
      .CFG(CFG)
  ) wr (
      .clk(clk),
      .rst_n(rst_n),
      .host_wr_open(top_host_open),
      .csr_host_open_pages(csr_host_open_pages),
      .s_axi_awid(s_axi_awid),
      .s_axi_awaddr(s_axi_awaddr),
      .s_axi_awlen(s_axi_awlen),
      .s_axi_awsize(s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata(s_axi_wdata),
      .s_axi_wstrb(s_axi_wstrb),
      .s_axi_wlast(s_axi_wlast),
      .s_axi_wvalid(s_axi_wvalid),
      .s_axi_wready(s_axi_wready),
      .s_axi_bid(s_axi_bid),
      .s_axi_bresp(s_axi_bresp),
      .s_axi_bvalid(s_axi_bvalid),
      .s_axi_bready(s_axi_bready),
      .host_haz_write_valid(host_haz_write_valid),
      .haz_host_write_ready(haz_host_write_ready),
      .host_haz_write(host_haz_write),
      .pbuf_host_wbuf_read(pbuf_host_wbuf_read),
      .pbuf_host_wbuf_tag(pbuf_host_wbuf_tag),
      .host_pbuf_wbuf_data(host_pbuf_wbuf_data),
      .pbuf_host_done_valid(pbuf_host_done_valid),
      .pbuf_host_done(pbuf_host_done),
      .wr_rd_seq(wr_rd_seq),
      .rd_wr_wait_valid(rd_wr_wait_valid),
      .rd_wr_wait_seq(rd_wr_wait_seq),
      .wr_host_outstanding(write_outstanding),
      .wr_host_partial(write_partial)
  );

  assign host_top_busy = (read_outstanding != '0) || (write_outstanding != '0) || write_partial;

endmodule
