// Riga-IMC inline memory compression block. The front end orders host
// requests per page, holds pages in frames and looks up their map entries;
// the compression path turns evicted frames into stored slabs; the memory
// side schedules stripes per subchannel, checks and decodes what it reads
// and owns the slab allocator. Registers sit on APB4 in rga_csr.
module rga_top
  import rga_pkg::*;
  import rga_host_pkg::*;
  import rga_csr_pkg::*;
#(
    parameter rga_cfg_t CFG = CFG_DEFAULT,
    localparam int unsigned ADDR_WIDTH = CFG.host_addr_width,
    localparam int unsigned SUBS = CFG.subchannels
) (
    input logic clk,
    input logic rst_n,

    // AXI4 slave
    input  axi_id_t                          s_axi_awid,
    input  logic       [     ADDR_WIDTH-1:0] s_axi_awaddr,
    input  axi_len_t                         s_axi_awlen,
    input  logic       [ AXI_SIZE_WIDTH-1:0] s_axi_awsize,
    input  logic       [AXI_BURST_WIDTH-1:0] s_axi_awburst,
    input  logic                             s_axi_awlock,
    input  logic       [                3:0] s_axi_awcache,
    input  logic       [                2:0] s_axi_awprot,
    input  logic       [                3:0] s_axi_awqos,
    input  logic                             s_axi_awvalid,
    output logic                             s_axi_awready,
    input  line_data_t                       s_axi_wdata,
    input  line_mask_t                       s_axi_wstrb,
    input  logic                             s_axi_wlast,
    input  logic                             s_axi_wvalid,
    output logic                             s_axi_wready,
    output axi_id_t                          s_axi_bid,
    output logic       [                1:0] s_axi_bresp,
    output logic                             s_axi_bvalid,
    input  logic                             s_axi_bready,
    input  axi_id_t                          s_axi_arid,
    input  logic       [     ADDR_WIDTH-1:0] s_axi_araddr,
    input  axi_len_t                         s_axi_arlen,
    input  logic       [ AXI_SIZE_WIDTH-1:0] s_axi_arsize,
    input  logic       [AXI_BURST_WIDTH-1:0] s_axi_arburst,
    input  logic                             s_axi_arlock,
    input  logic       [                3:0] s_axi_arcache,
    input  logic       [                2:0] s_axi_arprot,
    input  logic       [                3:0] s_axi_arqos,
    input  logic                             s_axi_arvalid,
    output logic                             s_axi_arready,
    output axi_id_t                          s_axi_rid,
    output line_data_t                       s_axi_rdata,
    output logic       [                1:0] s_axi_rresp,
    output logic                             s_axi_rlast,
    output logic                             s_axi_rvalid,
    input  logic                             s_axi_rready,

    // APB4 registers
    input  logic                      apb_psel,
    input  logic                      apb_penable,
    input  logic                      apb_pwrite,
    input  logic [APB_ADDR_WIDTH-1:0] apb_paddr,
    input  logic [APB_DATA_WIDTH-1:0] apb_pwdata,
    input  logic [               3:0] apb_pstrb,
    input  logic [               2:0] apb_pprot,
    output logic                      apb_pready,
    output logic [APB_DATA_WIDTH-1:0] apb_prdata,
    output logic                      apb_pslverr,
    output logic                      irq,

    // Stripe ports, one per subchannel
    output logic         stripe_cmd_valid[SUBS],
    input  logic         stripe_cmd_ready[SUBS],
    output stripe_cmd_t  stripe_cmd      [SUBS],
    output stripe_data_t stripe_cmd_wdata[SUBS],
    input  logic         stripe_rsp_valid[SUBS],
    input  stripe_rsp_t  stripe_rsp      [SUBS]
);

  localparam int unsigned STREAMS = CFG.compressors;

  // Registers and commands
  csr_cfg_t csr_cfg;
  logic csr_cmd_valid;
  logic cmd_csr_ready;
  csr_cmd_t csr_cmd;
  logic cmd_csr_done;
  logic csr_host_init_busy;
  logic csr_unit_init_done;
  logic unit_csr_ready;
  logic unit_csr_idle;
  stripe_addr_t [MAX_SUBCHANNELS-1:0] alloc_csr_free_stripes;
  csr_strobe_t unit_csr_strobe;

  // Front-end status
  logic front_mem_alloc_init;
  logic mem_front_alloc_busy;
  logic front_top_ready;
  logic front_top_idle;
  logic [15:0] front_csr_free_frames;
  csr_stat_event_t front_csr_stat;
  logic front_csr_map_corrected;
  logic front_csr_map_error_valid;
  logic front_csr_poisoned;
  rga_map_pkg::map_error_t front_csr_map_error;

  // Eviction streams and their end
  logic front_comp_line_valid[STREAMS];
  logic comp_front_line_ready[STREAMS];
  rga_pbuf_pkg::pbuf_stream_line_t front_comp_line[STREAMS];
  logic comp_front_commit_valid;
  logic front_comp_commit_ready;
  evict_commit_t comp_front_commit;
  logic comp_front_withdraw_valid;
  logic front_comp_withdraw_ready;
  evict_job_t comp_front_withdraw;
  logic comp_top_idle;
  logic comp_csr_withdrawn;

  // Read and fill jobs
  logic front_mem_read_valid;
  logic mem_front_read_ready;
  rga_top_pkg::top_read_req_t front_mem_read;
  logic mem_front_line_valid;
  dec_line_t mem_front_line;
  logic mem_front_fill_valid;
  logic front_mem_fill_ready;
  rga_lzd_pkg::lzd_fill_line_t mem_front_fill;

  // Map-table stripes
  logic front_mem_meta_read_valid[SUBS];
  logic mem_front_meta_read_ready[SUBS];
  rga_chan_pkg::chan_meta_read_t front_mem_meta_read[SUBS];
  logic mem_front_meta_rsp_valid[SUBS];
  logic front_mem_meta_rsp_ready[SUBS];
  rga_chan_pkg::chan_meta_rsp_t mem_front_meta_rsp[SUBS];
  logic front_mem_meta_write_valid[SUBS];
  logic mem_front_meta_write_ready[SUBS];
  stripe_write_t front_mem_meta_write[SUBS];
  logic mem_front_meta_done_valid[SUBS];
  rga_chan_pkg::chan_write_done_t mem_front_meta_done[SUBS];

  // Map-table check on the shared RS decoder
  logic front_mem_rsdec_valid;
  logic mem_front_rsdec_ready;
  rga_integ_pkg::rs_request_t front_mem_rsdec_request;
  logic mem_front_rsdec_valid;
  rga_integ_pkg::rs_result_t mem_front_rsdec_result;

  // Slabs and readers
  logic front_mem_free_valid;
  logic mem_front_free_ready;
  slab_free_t front_mem_free;
  logic front_mem_reader_enter;
  epoch_t mem_front_reader_epoch;
  logic front_mem_reader_leave;
  epoch_t front_mem_reader_leave_epoch;
  logic mem_front_retry;
  logic mem_front_poison_valid;
  logic front_mem_poison_ready;
  rga_top_pkg::top_poison_t mem_front_poison;
  logic comp_mem_slab_valid;
  logic mem_comp_slab_ready;
  slab_req_t comp_mem_slab;
  logic mem_comp_grant_valid;
  logic comp_mem_grant_ready;
  slab_grant_t mem_comp_grant;

  // Eviction stripes
  logic comp_mem_write_valid[SUBS];
  logic mem_comp_write_ready[SUBS];
  stripe_write_t comp_mem_write[SUBS];
  logic mem_comp_write_done_valid[SUBS];
  rga_chan_pkg::chan_write_done_t mem_comp_write_done[SUBS];

  // Register slices between the clusters
  csr_cfg_t csr_comp_cfg_q;
  logic comp_slice_slab_valid;
  logic slice_comp_slab_ready;
  slab_req_t comp_slice_slab;
  logic slice_front_meta_rsp_valid[SUBS];
  logic front_slice_meta_rsp_ready[SUBS];
  rga_chan_pkg::chan_meta_rsp_t slice_front_meta_rsp[SUBS];
  logic [SUBS-1:0] meta_rsp_held;
  logic slice_front_meta_done_valid_q[SUBS];
  rga_chan_pkg::chan_write_done_t slice_front_meta_done_q[SUBS];
  logic [SUBS-1:0] meta_done_held;
  logic slices_idle;

  // Memory-side status
  logic mem_top_ready;
  logic mem_top_idle;
  stripe_addr_t mem_csr_free_stripes[SUBS];
  logic mem_csr_capacity_low;
  logic mem_csr_node_valid;
  rga_alloc_pkg::node_event_t mem_csr_node;
  logic mem_csr_list_error;
  csr_err_incr_t mem_csr_err;
  csr_log_event_t mem_csr_log;

  rga_csr #(
      .CFG(CFG)
  ) u_csr (
      .clk(clk),
      .rst_n(rst_n),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_pprot(apb_pprot),
      .apb_pready(apb_pready),
      .apb_prdata(apb_prdata),
      .apb_pslverr(apb_pslverr),
      .irq(irq),
      .csr_unit_cfg(csr_cfg),
      .csr_cmd_valid(csr_cmd_valid),
      .cmd_csr_ready(cmd_csr_ready),
      .csr_cmd(csr_cmd),
      .cmd_csr_done(cmd_csr_done),
      .csr_host_init_busy(csr_host_init_busy),
      .csr_unit_init_done(csr_unit_init_done),
      .unit_csr_ready(unit_csr_ready),
      .unit_csr_idle(unit_csr_idle),
      .alloc_csr_free_stripes(alloc_csr_free_stripes),
      .pbuf_csr_free_frames(front_csr_free_frames),
      .unit_csr_strobe(unit_csr_strobe)
  );

  rga_top_front #(
      .CFG(CFG)
  ) u_front (
      .clk(clk),
      .rst_n(rst_n),
      .s_axi_awid(s_axi_awid),
      .s_axi_awaddr(s_axi_awaddr),
      .s_axi_awlen(s_axi_awlen),
      .s_axi_awsize(s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awlock(s_axi_awlock),
      .s_axi_awcache(s_axi_awcache),
      .s_axi_awprot(s_axi_awprot),
      .s_axi_awqos(s_axi_awqos),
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
      .s_axi_arid(s_axi_arid),
      .s_axi_araddr(s_axi_araddr),
      .s_axi_arlen(s_axi_arlen),
      .s_axi_arsize(s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arlock(s_axi_arlock),
      .s_axi_arcache(s_axi_arcache),
      .s_axi_arprot(s_axi_arprot),
      .s_axi_arqos(s_axi_arqos),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid(s_axi_rid),
      .s_axi_rdata(s_axi_rdata),
      .s_axi_rresp(s_axi_rresp),
      .s_axi_rlast(s_axi_rlast),
      .s_axi_rvalid(s_axi_rvalid),
      .s_axi_rready(s_axi_rready),
      .csr_cfg(csr_cfg),
      .csr_front_host_open(!csr_host_init_busy),
      .csr_cmd_valid(csr_cmd_valid),
      .cmd_csr_ready(cmd_csr_ready),
      .csr_cmd(csr_cmd),
      .cmd_csr_done(cmd_csr_done),
      .front_mem_alloc_init(front_mem_alloc_init),
      .mem_front_alloc_busy(mem_front_alloc_busy),
      .front_top_ready(front_top_ready),
      .front_top_idle(front_top_idle),
      .front_csr_free_frames(front_csr_free_frames),
      .front_csr_stat(front_csr_stat),
      .front_csr_map_corrected(front_csr_map_corrected),
      .front_csr_map_error_valid(front_csr_map_error_valid),
      .front_csr_map_error(front_csr_map_error),
      .front_csr_poisoned(front_csr_poisoned),
      .front_comp_line_valid(front_comp_line_valid),
      .comp_front_line_ready(comp_front_line_ready),
      .front_comp_line(front_comp_line),
      .comp_front_commit_valid(comp_front_commit_valid),
      .front_comp_commit_ready(front_comp_commit_ready),
      .comp_front_commit(comp_front_commit),
      .comp_front_withdraw_valid(comp_front_withdraw_valid),
      .front_comp_withdraw_ready(front_comp_withdraw_ready),
      .comp_front_withdraw(comp_front_withdraw),
      .front_mem_read_valid(front_mem_read_valid),
      .mem_front_read_ready(mem_front_read_ready),
      .front_mem_read(front_mem_read),
      .mem_front_line_valid(mem_front_line_valid),
      .mem_front_line(mem_front_line),
      .mem_front_fill_valid(mem_front_fill_valid),
      .front_mem_fill_ready(front_mem_fill_ready),
      .mem_front_fill(mem_front_fill),
      .front_mem_meta_read_valid(front_mem_meta_read_valid),
      .mem_front_meta_read_ready(mem_front_meta_read_ready),
      .front_mem_meta_read(front_mem_meta_read),
      .mem_front_meta_rsp_valid(slice_front_meta_rsp_valid),
      .front_mem_meta_rsp_ready(front_slice_meta_rsp_ready),
      .mem_front_meta_rsp(slice_front_meta_rsp),
      .front_mem_meta_write_valid(front_mem_meta_write_valid),
      .mem_front_meta_write_ready(mem_front_meta_write_ready),
      .front_mem_meta_write(front_mem_meta_write),
      .mem_front_meta_done_valid(slice_front_meta_done_valid_q),
      .mem_front_meta_done(slice_front_meta_done_q),
      .front_mem_rsdec_valid(front_mem_rsdec_valid),
      .mem_front_rsdec_ready(mem_front_rsdec_ready),
      .front_mem_rsdec_request(front_mem_rsdec_request),
      .mem_front_rsdec_valid(mem_front_rsdec_valid),
      .mem_front_rsdec_result(mem_front_rsdec_result),
      .front_mem_free_valid(front_mem_free_valid),
      .mem_front_free_ready(mem_front_free_ready),
      .front_mem_free(front_mem_free),
      .front_mem_reader_enter(front_mem_reader_enter),
      .mem_front_reader_epoch(mem_front_reader_epoch),
      .front_mem_reader_leave(front_mem_reader_leave),
      .front_mem_reader_leave_epoch(front_mem_reader_leave_epoch),
      .mem_front_retry(mem_front_retry),
      .mem_front_poison_valid(mem_front_poison_valid),
      .front_mem_poison_ready(front_mem_poison_ready),
      .mem_front_poison(mem_front_poison)
  );

  rga_top_compress #(
      .CFG(CFG)
  ) u_compress (
      .clk(clk),
      .rst_n(rst_n),
      .csr_cfg(csr_comp_cfg_q),
      .comp_top_idle(comp_top_idle),
      .comp_csr_withdrawn(comp_csr_withdrawn),
      .front_comp_line_valid(front_comp_line_valid),
      .comp_front_line_ready(comp_front_line_ready),
      .front_comp_line(front_comp_line),
      .comp_front_commit_valid(comp_front_commit_valid),
      .front_comp_commit_ready(front_comp_commit_ready),
      .comp_front_commit(comp_front_commit),
      .comp_front_withdraw_valid(comp_front_withdraw_valid),
      .front_comp_withdraw_ready(front_comp_withdraw_ready),
      .comp_front_withdraw(comp_front_withdraw),
      .comp_mem_slab_valid(comp_slice_slab_valid),
      .mem_comp_slab_ready(slice_comp_slab_ready),
      .comp_mem_slab(comp_slice_slab),
      .mem_comp_grant_valid(mem_comp_grant_valid),
      .comp_mem_grant_ready(comp_mem_grant_ready),
      .mem_comp_grant(mem_comp_grant),
      .comp_mem_write_valid(comp_mem_write_valid),
      .mem_comp_write_ready(mem_comp_write_ready),
      .comp_mem_write(comp_mem_write),
      .mem_comp_write_done_valid(mem_comp_write_done_valid),
      .mem_comp_write_done(mem_comp_write_done)
  );

  rga_top_memory #(
      .CFG(CFG)
  ) u_memory (
      .clk(clk),
      .rst_n(rst_n),
      .csr_cfg(csr_cfg),
      .csr_mem_latency(rga_chan_pkg::latency_t'(csr_cfg.dram_latency)),
      .mem_top_ready(mem_top_ready),
      .mem_top_idle(mem_top_idle),
      .front_mem_alloc_init(front_mem_alloc_init),
      .mem_front_alloc_busy(mem_front_alloc_busy),
      .mem_csr_free_stripes(mem_csr_free_stripes),
      .mem_csr_capacity_low(mem_csr_capacity_low),
      .mem_csr_node_valid(mem_csr_node_valid),
      .mem_csr_node(mem_csr_node),
      .mem_csr_list_error(mem_csr_list_error),
      .mem_csr_err(mem_csr_err),
      .mem_csr_log(mem_csr_log),
      .front_mem_read_valid(front_mem_read_valid),
      .mem_front_read_ready(mem_front_read_ready),
      .front_mem_read(front_mem_read),
      .mem_front_line_valid(mem_front_line_valid),
      .mem_front_line(mem_front_line),
      .mem_front_fill_valid(mem_front_fill_valid),
      .front_mem_fill_ready(front_mem_fill_ready),
      .mem_front_fill(mem_front_fill),
      .front_mem_meta_read_valid(front_mem_meta_read_valid),
      .mem_front_meta_read_ready(mem_front_meta_read_ready),
      .front_mem_meta_read(front_mem_meta_read),
      .mem_front_meta_rsp_valid(mem_front_meta_rsp_valid),
      .front_mem_meta_rsp_ready(front_mem_meta_rsp_ready),
      .mem_front_meta_rsp(mem_front_meta_rsp),
      .front_mem_meta_write_valid(front_mem_meta_write_valid),
      .mem_front_meta_write_ready(mem_front_meta_write_ready),
      .front_mem_meta_write(front_mem_meta_write),
      .mem_front_meta_done_valid(mem_front_meta_done_valid),
      .mem_front_meta_done(mem_front_meta_done),
      .front_mem_rsdec_valid(front_mem_rsdec_valid),
      .mem_front_rsdec_ready(mem_front_rsdec_ready),
      .front_mem_rsdec_request(front_mem_rsdec_request),
      .mem_front_rsdec_valid(mem_front_rsdec_valid),
      .mem_front_rsdec_result(mem_front_rsdec_result),
      .front_mem_free_valid(front_mem_free_valid),
      .mem_front_free_ready(mem_front_free_ready),
      .front_mem_free(front_mem_free),
      .front_mem_reader_enter(front_mem_reader_enter),
      .mem_front_reader_epoch(mem_front_reader_epoch),
      .front_mem_reader_leave(front_mem_reader_leave),
      .front_mem_reader_leave_epoch(front_mem_reader_leave_epoch),
      .mem_front_retry(mem_front_retry),
      .mem_front_poison_valid(mem_front_poison_valid),
      .front_mem_poison_ready(front_mem_poison_ready),
      .mem_front_poison(mem_front_poison),
      .comp_mem_slab_valid(comp_mem_slab_valid),
      .mem_comp_slab_ready(mem_comp_slab_ready),
      .comp_mem_slab(comp_mem_slab),
      .mem_comp_grant_valid(mem_comp_grant_valid),
      .comp_mem_grant_ready(comp_mem_grant_ready),
      .mem_comp_grant(mem_comp_grant),
      .comp_mem_write_valid(comp_mem_write_valid),
      .mem_comp_write_ready(mem_comp_write_ready),
      .comp_mem_write(comp_mem_write),
      .mem_comp_write_done_valid(mem_comp_write_done_valid),
      .mem_comp_write_done(mem_comp_write_done),
      .stripe_cmd_valid(stripe_cmd_valid),
      .stripe_cmd_ready(stripe_cmd_ready),
      .stripe_cmd(stripe_cmd),
      .stripe_cmd_wdata(stripe_cmd_wdata),
      .stripe_rsp_valid(stripe_rsp_valid),
      .stripe_rsp(stripe_rsp)
  );

  // Register slices. The compression path reads its thresholds from a copy
  // one cycle behind the registers, which no page can notice.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_comp_cfg_q <= '0;
      csr_comp_cfg_q.seg_log2 <= SEG_LOG2_RESET;
      csr_comp_cfg_q.mu_blk <= MU_BLK_RESET;
      csr_comp_cfg_q.mu_huff <= MU_HUFF_RESET;
      csr_comp_cfg_q.phi <= PHI_RESET;
    end else begin
      csr_comp_cfg_q <= csr_cfg;
    end
  end

  rga_top_skid #(
      .data_t(slab_req_t)
  ) slab_slice (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(comp_slice_slab_valid),
      .in_ready(slice_comp_slab_ready),
      .in_data(comp_slice_slab),
      .out_valid(comp_mem_slab_valid),
      .out_ready(mem_comp_slab_ready),
      .out_data(comp_mem_slab)
  );

  for (genvar sub = 0; sub < SUBS; sub++) begin : g_meta
    rga_top_skid #(
        .data_t(rga_chan_pkg::chan_meta_rsp_t)
    ) rsp_slice (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(mem_front_meta_rsp_valid[sub]),
        .in_ready(front_mem_meta_rsp_ready[sub]),
        .in_data(mem_front_meta_rsp[sub]),
        .out_valid(slice_front_meta_rsp_valid[sub]),
        .out_ready(front_slice_meta_rsp_ready[sub]),
        .out_data(slice_front_meta_rsp[sub])
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slice_front_meta_done_valid_q[sub] <= 1'b0;
      end else begin
        slice_front_meta_done_valid_q[sub] <= mem_front_meta_done_valid[sub];
      end
    end

    always_ff @(posedge clk) begin
      if (mem_front_meta_done_valid[sub]) begin
        slice_front_meta_done_q[sub] <= mem_front_meta_done[sub];
      end
    end

    assign meta_rsp_held[sub]  = slice_front_meta_rsp_valid[sub];
    assign meta_done_held[sub] = slice_front_meta_done_valid_q[sub];
  end

  assign slices_idle = !comp_mem_slab_valid && (meta_rsp_held == '0) && (meta_done_held == '0);

  // Status to the registers
  assign unit_csr_ready = front_top_ready && mem_top_ready;
  assign unit_csr_idle = front_top_idle && comp_top_idle && mem_top_idle && slices_idle;

  for (genvar s = 0; s < MAX_SUBCHANNELS; s++) begin : g_free
    if (s < SUBS) begin : g_present
      assign alloc_csr_free_stripes[s] = mem_csr_free_stripes[s];
    end else begin : g_absent
      assign alloc_csr_free_stripes[s] = '0;
    end
  end

  // Metadata errors
  // A map-table stripe or free-list node that fails its check bytes counts
  // as inline corrected or uncorrectable. Its log entry waits one entry deep
  // for a cycle in which the memory side logs nothing, and a map error goes
  // ahead of a node event.
  localparam logic [3:0] LOG_INLINE_CORRECTED = 4'd4;
  localparam logic [3:0] LOG_INLINE_UNCORRECTABLE = 4'd5;
  localparam logic [DEVICE_WIDTH-1:0] LOG_NO_DEVICE = '1;

  logic map_log_pending_q;
  rga_map_pkg::map_error_t map_log_q;
  logic map_log_take;
  logic node_log_pending_q;
  rga_alloc_pkg::node_event_t node_log_q;
  logic node_log_take;
  logic node_corrected;
  logic node_uncorrectable;

  assign map_log_take = map_log_pending_q && !mem_csr_log.valid;
  assign node_log_take = node_log_pending_q && !mem_csr_log.valid && !map_log_pending_q;
  assign node_corrected = mem_csr_node_valid && !mem_csr_node.uncorrectable;
  assign node_uncorrectable = mem_csr_node_valid && mem_csr_node.uncorrectable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_log_pending_q <= 1'b0;
    end else if (front_csr_map_error_valid || map_log_take) begin
      map_log_pending_q <= front_csr_map_error_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_log_q <= '0;
    end else if (front_csr_map_error_valid) begin
      map_log_q <= front_csr_map_error;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      node_log_pending_q <= 1'b0;
    end else if (mem_csr_node_valid || node_log_take) begin
      node_log_pending_q <= mem_csr_node_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      node_log_q <= '0;
    end else if (mem_csr_node_valid) begin
      node_log_q <= mem_csr_node;
    end
  end

  always_comb begin
    unit_csr_strobe = '0;
    unit_csr_strobe.err = mem_csr_err;
    unit_csr_strobe.err.inline_corrected = mem_csr_err.inline_corrected +
        csr_incr_t'(front_csr_map_corrected) + csr_incr_t'(node_corrected);
    unit_csr_strobe.err.poisoned = mem_csr_err.poisoned + csr_incr_t'(front_csr_poisoned);
    unit_csr_strobe.err.inline_uncorrectable = mem_csr_err.inline_uncorrectable +
        csr_incr_t'(front_csr_map_error_valid) + csr_incr_t'(node_uncorrectable);
    unit_csr_strobe.stat = front_csr_stat;
    unit_csr_strobe.evict_withdrawn = comp_csr_withdrawn;
    if (mem_csr_log.valid) begin
      unit_csr_strobe.log = mem_csr_log;
    end else if (map_log_pending_q) begin
      unit_csr_strobe.log.valid = 1'b1;
      unit_csr_strobe.log.source = JOB_MAP_READ;
      unit_csr_strobe.log.sub = map_log_q.sub;
      unit_csr_strobe.log.device = LOG_NO_DEVICE;
      unit_csr_strobe.log.kind = LOG_INLINE_UNCORRECTABLE;
      unit_csr_strobe.log.stripe = map_log_q.addr;
    end else if (node_log_pending_q) begin
      unit_csr_strobe.log.valid = 1'b1;
      unit_csr_strobe.log.source = JOB_FREELIST_READ;
      unit_csr_strobe.log.sub = node_log_q.sub;
      unit_csr_strobe.log.device = node_log_q.device_valid ? node_log_q.device : LOG_NO_DEVICE;
      unit_csr_strobe.log.kind = node_log_q.uncorrectable ? LOG_INLINE_UNCORRECTABLE :
          LOG_INLINE_CORRECTED;
      unit_csr_strobe.log.stripe = node_log_q.stripe;
    end
  end

endmodule
