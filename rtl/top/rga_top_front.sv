// Front-end cluster of rga_top: the AXI4 slave, the hazard table, the page
// buffer and the map cache, with the glue that lets them meet. The hazard
// table places reads and page operations at stage A, where the page buffer
// takes them at once and a queue feeds them to the map cache one a cycle.
// Page-buffer and map results complete reads or turn into read jobs, and the
// eviction side runs fills, commits and frees. Commands run beside it.
module rga_top_front
  import rga_pkg::*;
  import rga_host_pkg::*;
  import rga_host_hazard_pkg::*;
  import rga_pbuf_pkg::*;
  import rga_map_pkg::*;
  import rga_integ_pkg::rs_request_t;
  import rga_integ_pkg::rs_result_t;
  import rga_chan_pkg::*;
  import rga_lzd_pkg::*;
  import rga_csr_pkg::*;
  import rga_top_pkg::*;
  import rga_top_front_pkg::*;
#(
    parameter rga_cfg_t CFG = CFG_DEFAULT,
    localparam int unsigned ADDR_WIDTH = CFG.host_addr_width,
    localparam int unsigned C = CFG.compressors,
    localparam int unsigned S = CFG.subchannels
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

    // Registers and commands
    input  csr_cfg_t               csr_cfg,
    input  logic                   csr_front_host_open,
    input  logic                   csr_cmd_valid,
    output logic                   cmd_csr_ready,
    input  csr_cmd_t               csr_cmd,
    output logic                   cmd_csr_done,
    output logic                   front_mem_alloc_init,
    input  logic                   mem_front_alloc_busy,
    output logic                   front_top_ready,
    output logic                   front_top_idle,
    output logic            [15:0] front_csr_free_frames,
    output csr_stat_event_t        front_csr_stat,
    output logic                   front_csr_map_corrected,
    output logic                   front_csr_map_error_valid,
    output map_error_t             front_csr_map_error,
    output logic                   front_csr_poisoned,

    // Eviction streams
    output logic              front_comp_line_valid[C],
    input  logic              comp_front_line_ready[C],
    output pbuf_stream_line_t front_comp_line      [C],

    // Eviction end
    input  logic          comp_front_commit_valid,
    output logic          front_comp_commit_ready,
    input  evict_commit_t comp_front_commit,
    input  logic          comp_front_withdraw_valid,
    output logic          front_comp_withdraw_ready,
    input  evict_job_t    comp_front_withdraw,

    // Read and fill jobs and their results
    output logic           front_mem_read_valid,
    input  logic           mem_front_read_ready,
    output top_read_req_t  front_mem_read,
    input  logic           mem_front_line_valid,
    input  dec_line_t      mem_front_line,
    input  logic           mem_front_fill_valid,
    output logic           front_mem_fill_ready,
    input  lzd_fill_line_t mem_front_fill,

    // Map-table stripes
    output logic             front_mem_meta_read_valid [S],
    input  logic             mem_front_meta_read_ready [S],
    output chan_meta_read_t  front_mem_meta_read       [S],
    input  logic             mem_front_meta_rsp_valid  [S],
    output logic             front_mem_meta_rsp_ready  [S],
    input  chan_meta_rsp_t   mem_front_meta_rsp        [S],
    output logic             front_mem_meta_write_valid[S],
    input  logic             mem_front_meta_write_ready[S],
    output stripe_write_t    front_mem_meta_write      [S],
    input  logic             mem_front_meta_done_valid [S],
    input  chan_write_done_t mem_front_meta_done       [S],
    output logic             front_mem_rsdec_valid,
    input  logic             mem_front_rsdec_ready,
    output rs_request_t      front_mem_rsdec_request,
    input  logic             mem_front_rsdec_valid,
    input  rs_result_t       mem_front_rsdec_result,

    // Slabs and readers
    output logic        front_mem_free_valid,
    input  logic        mem_front_free_ready,
    output slab_free_t  front_mem_free,
    output logic        front_mem_reader_enter,
    input  epoch_t      mem_front_reader_epoch,
    output logic        front_mem_reader_leave,
    output epoch_t      front_mem_reader_leave_epoch,
    input  logic        mem_front_retry,
    input  logic        mem_front_poison_valid,
    output logic        front_mem_poison_ready,
    input  top_poison_t mem_front_poison
);

  // Cycle count for acceptance stamps. It starts with the dispatcher's own
  // count at reset and steps with it, so both give the same time.
  deadline_t time_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_q <= '0;
    end else begin
      time_q <= time_q + 1'b1;
    end
  end

  // Readiness after reset
  logic map_top_ready;
  logic ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else if (map_top_ready) begin
      ready_q <= 1'b1;
    end
  end

  assign front_top_ready = ready_q;

  // Command side
  logic cmd_top_block;
  logic cmd_top_meta;
  logic cmd_top_clear;
  logic top_cmd_idle;
  logic cmd_haz_zero_valid;
  logic haz_cmd_zero_ready;
  page_t cmd_haz_zero_page;
  logic evict_cmd_zero_credit;
  logic cmd_evict_zero_issue;
  logic evict_cmd_zero_done;
  logic cmd_meta_write_valid[S];
  logic meta_cmd_write_ready[S];
  stripe_write_t cmd_meta_write[S];
  logic meta_cmd_done_valid[S];
  logic cmd_pbuf_flush_start;
  logic cmd_pbuf_invalidate_start;
  logic pbuf_cmd_flush_busy;
  logic pbuf_cmd_invalidate_busy;
  logic cmd_map_scan_start;
  map_scan_mode_e cmd_map_scan_mode;
  logic map_cmd_scan_busy;

  // AXI front end
  logic host_haz_read_valid;
  logic haz_host_read_ready;
  host_read_req_t host_haz_read;
  logic host_haz_write_valid;
  logic haz_host_write_ready;
  host_write_req_t host_haz_write;
  logic read_host_frame_valid;
  host_read_frame_t read_host_frame;
  logic read_host_resolve_valid;
  read_tag_t read_host_resolve_tag;
  logic read_host_line_valid;
  dec_line_t read_host_line;
  logic pbuf_host_wbuf_read;
  write_tag_t pbuf_host_wbuf_tag;
  line_data_t host_pbuf_wbuf_data;
  logic pbuf_host_done_valid_c;
  logic pbuf_done_valid_c;
  pbuf_write_done_t pbuf_host_done_c;
  host_write_done_t host_done;
  logic host_top_busy;

  assign host_done.tag  = pbuf_host_done_c.tag;
  assign host_done.resp = pbuf_host_done_c.resp;

  rga_host_axi #(
      .CFG(CFG)
  ) host (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .top_host_open         (csr_front_host_open && ready_q && !cmd_top_block),
      .csr_host_open_pages   (csr_cfg.open_pages),
      .s_axi_awid            (s_axi_awid),
      .s_axi_awaddr          (s_axi_awaddr),
      .s_axi_awlen           (s_axi_awlen),
      .s_axi_awsize          (s_axi_awsize),
      .s_axi_awburst         (s_axi_awburst),
      .s_axi_awlock          (s_axi_awlock),
      .s_axi_awcache         (s_axi_awcache),
      .s_axi_awprot          (s_axi_awprot),
      .s_axi_awqos           (s_axi_awqos),
      .s_axi_awvalid         (s_axi_awvalid),
      .s_axi_awready         (s_axi_awready),
      .s_axi_wdata           (s_axi_wdata),
      .s_axi_wstrb           (s_axi_wstrb),
      .s_axi_wlast           (s_axi_wlast),
      .s_axi_wvalid          (s_axi_wvalid),
      .s_axi_wready          (s_axi_wready),
      .s_axi_bid             (s_axi_bid),
      .s_axi_bresp           (s_axi_bresp),
      .s_axi_bvalid          (s_axi_bvalid),
      .s_axi_bready          (s_axi_bready),
      .s_axi_arid            (s_axi_arid),
      .s_axi_araddr          (s_axi_araddr),
      .s_axi_arlen           (s_axi_arlen),
      .s_axi_arsize          (s_axi_arsize),
      .s_axi_arburst         (s_axi_arburst),
      .s_axi_arlock          (s_axi_arlock),
      .s_axi_arcache         (s_axi_arcache),
      .s_axi_arprot          (s_axi_arprot),
      .s_axi_arqos           (s_axi_arqos),
      .s_axi_arvalid         (s_axi_arvalid),
      .s_axi_arready         (s_axi_arready),
      .s_axi_rid             (s_axi_rid),
      .s_axi_rdata           (s_axi_rdata),
      .s_axi_rresp           (s_axi_rresp),
      .s_axi_rlast           (s_axi_rlast),
      .s_axi_rvalid          (s_axi_rvalid),
      .s_axi_rready          (s_axi_rready),
      .host_haz_read_valid   (host_haz_read_valid),
      .haz_host_read_ready   (haz_host_read_ready),
      .host_haz_read         (host_haz_read),
      .host_haz_write_valid  (host_haz_write_valid),
      .haz_host_write_ready  (haz_host_write_ready),
      .host_haz_write        (host_haz_write),
      .haz_host_frame_valid  (read_host_frame_valid),
      .haz_host_frame        (read_host_frame),
      .haz_host_resolve_valid(read_host_resolve_valid),
      .haz_host_resolve_tag  (read_host_resolve_tag),
      .dec_host_line_valid   (read_host_line_valid),
      .dec_host_line         (read_host_line),
      .pbuf_host_wbuf_read   (pbuf_host_wbuf_read),
      .pbuf_host_wbuf_tag    (pbuf_host_wbuf_tag),
      .host_pbuf_wbuf_data   (host_pbuf_wbuf_data),
      .pbuf_host_done_valid  (pbuf_host_done_valid_c),
      .pbuf_host_done        (host_done),
      .host_top_busy         (host_top_busy)
  );

  // Hazard table
  logic evict_haz_victim_valid;
  logic haz_evict_victim_ready;
  haz_victim_t evict_haz_victim;
  haz_frame_op_t haz_withdraw;
  logic evict_haz_fill_done_valid;
  logic haz_evict_fill_done_ready;
  haz_frame_op_t evict_haz_fill_done;
  logic evict_haz_commit_valid;
  logic haz_evict_commit_ready;
  evict_commit_t evict_haz_commit;
  logic mapq_haz_room;
  logic pbuf_haz_frame_ready;
  logic haz_read_valid_a;
  haz_read_t haz_read_a;
  logic haz_op_valid_a;
  haz_op_t haz_op_a;
  logic read_haz_resolve_valid;
  haz_resolve_t read_haz_resolve;
  logic read_haz_leave_valid;
  reader_t read_haz_leave;
  logic haz_reader_enter;
  logic haz_reader_leave;
  epoch_t haz_reader_leave_epoch;
  logic haz_top_busy;
  logic poison_haz_valid;
  logic haz_poison_ready;
  haz_poison_req_t poison_haz;
  logic map_haz_poison_done;
  logic map_haz_poison_convert;

  assign haz_withdraw.page  = comp_front_withdraw.page;
  assign haz_withdraw.frame = comp_front_withdraw.frame;

  rga_host_hazard hazard (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .host_haz_read_valid     (host_haz_read_valid),
      .haz_host_read_ready     (haz_host_read_ready),
      .host_haz_read           (host_haz_read),
      .host_haz_write_valid    (host_haz_write_valid),
      .haz_host_write_ready    (haz_host_write_ready),
      .host_haz_write          (host_haz_write),
      .pbuf_haz_victim_valid   (evict_haz_victim_valid),
      .haz_pbuf_victim_ready   (haz_evict_victim_ready),
      .pbuf_haz_victim         (evict_haz_victim),
      .pbuf_haz_withdraw_valid (comp_front_withdraw_valid),
      .haz_pbuf_withdraw_ready (front_comp_withdraw_ready),
      .pbuf_haz_withdraw       (haz_withdraw),
      .pbuf_haz_fill_done_valid(evict_haz_fill_done_valid),
      .haz_pbuf_fill_done_ready(haz_evict_fill_done_ready),
      .pbuf_haz_fill_done      (evict_haz_fill_done),
      .commit_haz_valid        (evict_haz_commit_valid),
      .haz_commit_ready        (haz_evict_commit_ready),
      .commit_haz              (evict_haz_commit),
      .csr_haz_zero_valid      (cmd_haz_zero_valid),
      .haz_csr_zero_ready      (haz_cmd_zero_ready),
      .csr_haz_zero_page       (cmd_haz_zero_page),
      .haz_csr_zero_done       (),
      .integ_haz_poison_valid  (poison_haz_valid),
      .haz_integ_poison_ready  (haz_poison_ready),
      .integ_haz_poison        (poison_haz),
      .chan_haz_scrub_valid    (1'b0),
      .haz_chan_scrub_ready    (),
      .chan_haz_scrub_page     ('0),
      .pbuf_haz_read_ready     (1'b1),
      .map_haz_read_ready      (mapq_haz_room),
      .pbuf_haz_op_ready       (1'b1),
      .map_haz_op_ready        (mapq_haz_room),
      .pbuf_haz_frame_ready    (pbuf_haz_frame_ready),
      .haz_pipe_read_valid_a   (haz_read_valid_a),
      .haz_pipe_read_a         (haz_read_a),
      .haz_pipe_op_valid_a     (haz_op_valid_a),
      .haz_pipe_op_a           (haz_op_a),
      .map_haz_resolve_valid_b (read_haz_resolve_valid),
      .map_haz_resolve_b       (read_haz_resolve),
      .map_haz_resolve_valid   (1'b0),
      .haz_map_resolve_ready   (),
      .map_haz_resolve         ('0),
      .map_haz_poison_done     (map_haz_poison_done),
      .map_haz_poison_convert  (map_haz_poison_convert),
      .read_haz_leave_valid    (read_haz_leave_valid),
      .read_haz_leave          (read_haz_leave),
      .reader_alloc_enter      (haz_reader_enter),
      .alloc_reader_epoch      (mem_front_reader_epoch),
      .reader_alloc_leave      (haz_reader_leave),
      .reader_alloc_leave_epoch(haz_reader_leave_epoch),
      .haz_top_busy            (haz_top_busy)
  );

  // Stage A toward the page buffer
  // A conversion's frame reservation goes in as a write without strobes
  // and marks the frame, and its completion is kept from the host.
  logic op_write_a;
  logic op_convert_a;
  logic convert_b_q;
  logic convert_c_q;
  logic op_pbuf_a;
  pbuf_read_req_t pbuf_read_a;
  pbuf_write_req_t pbuf_write_a;
  pbuf_op_req_t pbuf_op_a;

  assign op_convert_a = haz_op_valid_a && (haz_op_a.kind == HAZ_OP_CONVERT);
  assign op_write_a   = (haz_op_valid_a && (haz_op_a.kind == HAZ_OP_WRITE)) || op_convert_a;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      convert_b_q <= 1'b0;
      convert_c_q <= 1'b0;
    end else begin
      convert_b_q <= op_convert_a;
      convert_c_q <= convert_b_q;
    end
  end

  assign pbuf_host_done_valid_c = pbuf_done_valid_c && !convert_c_q;

  assign pbuf_read_a.page = haz_read_a.page;
  assign pbuf_read_a.line = haz_read_a.line;
  assign pbuf_read_a.tag = haz_read_a.tag;
  assign pbuf_write_a.page = haz_op_a.page;
  assign pbuf_write_a.line = haz_op_a.line;
  assign pbuf_write_a.tag = haz_op_a.write_tag;
  assign pbuf_write_a.strb = haz_op_a.strb;

  always_comb begin
    op_pbuf_a = haz_op_valid_a;
    pbuf_op_a.page = haz_op_a.page;
    pbuf_op_a.frame = haz_op_a.frame;
    unique case (haz_op_a.kind)
      HAZ_OP_EVICT_COMMIT: pbuf_op_a.op = PBUF_OP_COMMIT;
      HAZ_OP_FILL_DONE: pbuf_op_a.op = PBUF_OP_FILL_DONE;
      HAZ_OP_EVICT_WITHDRAW: pbuf_op_a.op = PBUF_OP_WITHDRAW;
      HAZ_OP_ZERO: pbuf_op_a.op = PBUF_OP_DROP;
      default: begin
        pbuf_op_a.op = PBUF_OP_DROP_CLEAN;
        op_pbuf_a = 1'b0;
      end
    endcase
  end

  // Stage A toward the map queue
  logic op_map_a;
  map_req_t map_read_req_a;
  map_req_t map_op_req_a;

  always_comb begin
    map_read_req_a = '0;
    map_read_req_a.op = MAP_OP_LOOKUP;
    map_read_req_a.id = map_id_t'({MAP_ID_READ, 8'(haz_read_a.tag)});
    map_read_req_a.page = haz_read_a.page;

    map_op_req_a = '0;
    map_op_req_a.page = haz_op_a.page;
    map_op_req_a.entry = haz_op_a.entry;
    op_map_a = haz_op_valid_a;
    unique case (haz_op_a.kind)
      HAZ_OP_EVICT_COMMIT: begin
        map_op_req_a.op = MAP_OP_COMMIT;
        map_op_req_a.id = map_id_t'({MAP_ID_COMMIT, 8'(haz_op_a.frame)});
      end
      HAZ_OP_ZERO: begin
        map_op_req_a.op = MAP_OP_ZERO;
        map_op_req_a.id = map_id_t'({MAP_ID_ZERO, MAP_INDEX_ZERO});
      end
      HAZ_OP_EVICT_START: begin
        map_op_req_a.op = MAP_OP_LOOKUP;
        map_op_req_a.id = map_id_t'({MAP_ID_EVICT, 8'(haz_op_a.frame)});
      end
      HAZ_OP_POISON: begin
        map_op_req_a.op = MAP_OP_POISON;
        map_op_req_a.id = map_id_t'({MAP_ID_ZERO, MAP_INDEX_POISON});
        map_op_req_a.entry = '0;
        map_op_req_a.entry.sub = haz_op_a.sub;
        map_op_req_a.entry.start_stripe = haz_op_a.start_stripe;
      end
      default: begin
        map_op_req_a.op = MAP_OP_LOOKUP;
        op_map_a = 1'b0;
      end
    endcase
  end

  logic mapq_map_valid;
  logic map_mapq_ready;
  map_req_t mapq_map_req;
  logic mapq_top_empty;

  rga_top_front_mapq map_queue (
      .clk           (clk),
      .rst_n         (rst_n),
      .read_mapq_push(haz_read_valid_a),
      .read_mapq_req (map_read_req_a),
      .op_mapq_push  (op_map_a),
      .op_mapq_req   (map_op_req_a),
      .mapq_haz_room (mapq_haz_room),
      .mapq_map_valid(mapq_map_valid),
      .map_mapq_ready(map_mapq_ready),
      .mapq_map_req  (mapq_map_req),
      .mapq_top_empty(mapq_top_empty)
  );

  // Page buffer
  logic pbuf_read_rsp_valid_c;
  pbuf_read_rsp_t pbuf_read_rsp_c;
  logic evict_pbuf_fill_valid;
  logic pbuf_evict_fill_ready;
  pbuf_fill_req_t evict_pbuf_fill;
  logic pbuf_evict_victim_valid;
  logic evict_pbuf_victim_ready;
  pbuf_victim_t pbuf_evict_victim;
  logic [FREE_LOW_WIDTH-1:0] pbuf_free_frames;
  logic pbuf_write_ready_a;
  logic pbuf_op_ready_a;
  logic pbuf_top_marked;

  rga_pbuf #(
      .CFG(CFG)
  ) pbuf (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .csr_pbuf_free_low        (csr_cfg.free_frame_low),
      .alloc_pbuf_retry         (mem_front_retry),
      .top_pbuf_clear           (cmd_top_clear),
      .pbuf_csr_free_frames     (pbuf_free_frames),
      .cmd_pbuf_flush_start     (cmd_pbuf_flush_start),
      .cmd_pbuf_invalidate_start(cmd_pbuf_invalidate_start),
      .pbuf_cmd_flush_busy      (pbuf_cmd_flush_busy),
      .pbuf_cmd_invalidate_busy (pbuf_cmd_invalidate_busy),
      .pbuf_top_marked          (pbuf_top_marked),
      .haz_pbuf_read_valid      (haz_read_valid_a),
      .pbuf_haz_read_ready      (),
      .haz_pbuf_read            (pbuf_read_a),
      .pbuf_haz_rsp_valid_c_q   (pbuf_read_rsp_valid_c),
      .pbuf_haz_rsp_c_q         (pbuf_read_rsp_c),
      .haz_pbuf_write_valid     (op_write_a),
      .pbuf_haz_write_ready     (pbuf_write_ready_a),
      .haz_pbuf_write           (pbuf_write_a),
      .haz_pbuf_write_mark      (op_convert_a),
      .pbuf_haz_frame_ready     (pbuf_haz_frame_ready),
      .pbuf_host_wbuf_read      (pbuf_host_wbuf_read),
      .pbuf_host_wbuf_tag       (pbuf_host_wbuf_tag),
      .host_pbuf_wbuf_data      (host_pbuf_wbuf_data),
      .pbuf_host_done_valid_c_q (pbuf_done_valid_c),
      .pbuf_host_done_c_q       (pbuf_host_done_c),
      .fill_pbuf_valid          (evict_pbuf_fill_valid),
      .pbuf_fill_ready          (pbuf_evict_fill_ready),
      .fill_pbuf_line           (evict_pbuf_fill),
      .haz_pbuf_op_valid        (op_pbuf_a),
      .pbuf_haz_op_ready        (pbuf_op_ready_a),
      .haz_pbuf_op              (pbuf_op_a),
      .pbuf_haz_victim_valid    (pbuf_evict_victim_valid),
      .haz_pbuf_victim_ready    (evict_pbuf_victim_ready),
      .pbuf_haz_victim          (pbuf_evict_victim),
      .pbuf_lzc_valid           (front_comp_line_valid),
      .lzc_pbuf_ready           (comp_front_line_ready),
      .pbuf_lzc_line            (front_comp_line)
  );

  assign front_csr_free_frames = pbuf_free_frames;

  // Map cache, with the init writer beside it on the metadata write ports
  logic map_result_valid;
  map_result_t map_result;
  front_map_id_t map_result_id;
  logic map_top_idle;
  logic map_write_valid[S];
  logic map_write_ready[S];
  stripe_write_t map_write[S];
  logic map_done_valid[S];

  rga_map #(
      .CFG(CFG)
  ) map (
      .clk                  (clk),
      .rst_n                (rst_n),
      .haz_map_req_valid    (mapq_map_valid),
      .map_haz_req_ready    (map_mapq_ready),
      .haz_map_req          (mapq_map_req),
      .map_haz_result_valid (map_result_valid),
      .map_haz_result       (map_result),
      .map_top_ready        (map_top_ready),
      .top_map_clear        (cmd_top_clear),
      .map_top_idle         (map_top_idle),
      .top_map_scan_start   (cmd_map_scan_start),
      .top_map_scan_mode    (cmd_map_scan_mode),
      .map_top_scan_busy    (map_cmd_scan_busy),
      .map_chan_read_valid  (front_mem_meta_read_valid),
      .map_chan_read_ready  (mem_front_meta_read_ready),
      .map_chan_read        (front_mem_meta_read),
      .chan_map_rsp_valid   (mem_front_meta_rsp_valid),
      .chan_map_rsp_ready   (front_mem_meta_rsp_ready),
      .chan_map_rsp         (mem_front_meta_rsp),
      .map_chan_write_valid (map_write_valid),
      .map_chan_write_ready (map_write_ready),
      .map_chan_write       (map_write),
      .chan_write_done_valid(map_done_valid),
      .chan_write_done      (mem_front_meta_done),
      .map_rsdec_valid      (front_mem_rsdec_valid),
      .rsdec_map_ready      (mem_front_rsdec_ready),
      .map_rsdec_request    (front_mem_rsdec_request),
      .rsdec_map_valid      (mem_front_rsdec_valid),
      .rsdec_map_result     (mem_front_rsdec_result),
      .map_csr_corrected    (front_csr_map_corrected),
      .map_csr_error_valid  (front_csr_map_error_valid),
      .map_csr_error        (front_csr_map_error)
  );

  // The init writer owns the write ports once the map cache is idle, and the
  // map cache sees none of their completions.
  for (genvar sub = 0; sub < S; sub++) begin : g_meta
    assign front_mem_meta_write_valid[sub] = cmd_top_meta ? cmd_meta_write_valid[sub] :
        map_write_valid[sub];
    assign front_mem_meta_write[sub] = cmd_top_meta ? cmd_meta_write[sub] : map_write[sub];
    assign map_write_ready[sub] = !cmd_top_meta && mem_front_meta_write_ready[sub];
    assign meta_cmd_write_ready[sub] = cmd_top_meta && mem_front_meta_write_ready[sub];
    assign map_done_valid[sub] = !cmd_top_meta && mem_front_meta_done_valid[sub];
    assign meta_cmd_done_valid[sub] = cmd_top_meta && mem_front_meta_done_valid[sub];
  end

  // Final map results go to their owner
  logic map_read_result_valid;
  logic map_evict_result_valid;

  assign map_result_id = front_map_id_t'(map_result.id);
  assign map_read_result_valid = map_result_valid && (map_result.status == MAP_RESULT_FINAL) &&
      (map_result_id.owner == MAP_ID_READ);
  assign map_evict_result_valid = map_result_valid && (map_result.status == MAP_RESULT_FINAL) &&
      (map_result_id.owner != MAP_ID_READ);

  // Poison requests end at their map result, applied or not. One applied to
  // a raw page goes on to convert it, through a frame reservation that the
  // hazard table runs once the result is in.
  assign map_haz_poison_done = map_result_valid && (map_result.status == MAP_RESULT_FINAL) &&
      (map_result_id.owner == MAP_ID_ZERO) && (map_result_id.index == MAP_INDEX_POISON);
  assign map_haz_poison_convert = map_haz_poison_done && map_result.applied &&
      (map_result.entry.mode == MODE_RAW);

  // A poison request changed its page when it found the failing slab still
  // named by a compressed entry that was not yet poisoned, or by a raw one
  assign front_csr_poisoned = map_haz_poison_convert || (map_haz_poison_done &&
      map_result.applied && !map_result.entry.poison);

  logic poison_top_idle;
  logic poison_cmd_open;
  read_tag_t poison_read_tag;
  tag_generation_t read_poison_generation;
  logic read_poison_answered;
  logic poison_read_hold_valid;
  read_tag_t poison_read_hold_tag;
  logic poison_read_place_valid;
  read_tag_t poison_read_place_tag;

  rga_top_front_poison poison (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .haz_poison_read_valid_a(haz_read_valid_a),
      .haz_poison_read_a      (haz_read_a),
      .read_poison_answered   (read_poison_answered),
      .poison_read_hold_valid (poison_read_hold_valid),
      .poison_read_hold_tag   (poison_read_hold_tag),
      .poison_read_place_valid(poison_read_place_valid),
      .poison_read_place_tag  (poison_read_place_tag),
      .mem_poison_valid       (mem_front_poison_valid),
      .poison_mem_ready       (front_mem_poison_ready),
      .mem_poison             (mem_front_poison),
      .poison_haz_valid       (poison_haz_valid),
      .haz_poison_ready       (haz_poison_ready),
      .poison_haz             (poison_haz),
      .map_poison_done        (map_haz_poison_done),
      .poison_cmd_open        (poison_cmd_open),
      .poison_read_tag        (poison_read_tag),
      .read_poison_generation (read_poison_generation),
      .poison_top_idle        (poison_top_idle)
  );

  // Read completion
  logic read_build_valid;
  front_job_src_t read_build;
  deadline_t read_build_stamp;
  csr_stat_event_t read_csr_stat;
  logic read_top_idle;

  rga_top_front_read read (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .top_read_time          (time_q),
      .haz_read_valid_a       (haz_read_valid_a),
      .haz_read_a             (haz_read_a),
      .pbuf_read_rsp_valid_c  (pbuf_read_rsp_valid_c),
      .pbuf_read_rsp_c        (pbuf_read_rsp_c),
      .read_host_frame_valid  (read_host_frame_valid),
      .read_host_frame        (read_host_frame),
      .map_read_result_valid  (map_read_result_valid),
      .map_read_result        (map_result),
      .read_haz_resolve_valid (read_haz_resolve_valid),
      .read_haz_resolve       (read_haz_resolve),
      .read_host_resolve_valid(read_host_resolve_valid),
      .read_host_resolve_tag  (read_host_resolve_tag),
      .read_build_valid       (read_build_valid),
      .read_build             (read_build),
      .read_build_stamp       (read_build_stamp),
      .poison_read_tag        (poison_read_tag),
      .read_poison_generation (read_poison_generation),
      .read_poison_answered   (read_poison_answered),
      .poison_read_hold_valid (poison_read_hold_valid),
      .poison_read_hold_tag   (poison_read_hold_tag),
      .poison_read_place_valid(poison_read_place_valid),
      .poison_read_place_tag  (poison_read_place_tag),
      .mem_read_line_valid    (mem_front_line_valid),
      .mem_read_line          (mem_front_line),
      .read_host_line_valid   (read_host_line_valid),
      .read_host_line         (read_host_line),
      .read_haz_leave_valid   (read_haz_leave_valid),
      .read_haz_leave         (read_haz_leave),
      .read_csr_stat          (read_csr_stat),
      .read_top_idle          (read_top_idle)
  );

  // Eviction side
  logic evict_build_valid;
  logic build_evict_ready;
  front_job_src_t evict_build;
  logic evict_epoch_enter_valid;
  logic evict_epoch_leave_valid;
  epoch_t evict_epoch_leave;
  csr_stat_event_t evict_csr_stat;
  logic evict_top_idle;
  logic cmd_evict_block;
  logic [COMMIT_SLOTS-1:0] evict_cmd_commit_busy;

  // Init holds victims back only once the host has nothing outstanding. A
  // write taken before the port closed may still wait for a frame, and only
  // an eviction and a drop can give it one.
  assign cmd_evict_block = cmd_top_meta || (cmd_top_block && !host_top_busy);

  rga_top_front_evict evict (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .top_evict_time           (time_q),
      .cmd_evict_block          (cmd_evict_block),
      .pbuf_evict_victim_valid  (pbuf_evict_victim_valid),
      .evict_pbuf_victim_ready  (evict_pbuf_victim_ready),
      .pbuf_evict_victim        (pbuf_evict_victim),
      .evict_haz_victim_valid   (evict_haz_victim_valid),
      .haz_evict_victim_ready   (haz_evict_victim_ready),
      .evict_haz_victim         (evict_haz_victim),
      .comp_front_commit_valid  (comp_front_commit_valid),
      .front_comp_commit_ready  (front_comp_commit_ready),
      .comp_front_commit        (comp_front_commit),
      .evict_haz_commit_valid   (evict_haz_commit_valid),
      .haz_evict_commit_ready   (haz_evict_commit_ready),
      .evict_haz_commit         (evict_haz_commit),
      .map_evict_result_valid   (map_evict_result_valid),
      .map_evict_result         (map_result),
      .cmd_evict_zero_issue     (cmd_evict_zero_issue),
      .evict_cmd_zero_credit    (evict_cmd_zero_credit),
      .evict_cmd_zero_done      (evict_cmd_zero_done),
      .evict_cmd_commit_busy    (evict_cmd_commit_busy),
      .front_mem_free_valid     (front_mem_free_valid),
      .mem_front_free_ready     (mem_front_free_ready),
      .front_mem_free           (front_mem_free),
      .evict_build_valid        (evict_build_valid),
      .build_evict_ready        (build_evict_ready),
      .evict_build              (evict_build),
      .mem_front_fill_valid     (mem_front_fill_valid),
      .front_mem_fill_ready     (front_mem_fill_ready),
      .mem_front_fill           (mem_front_fill),
      .evict_pbuf_fill_valid    (evict_pbuf_fill_valid),
      .pbuf_evict_fill_ready    (pbuf_evict_fill_ready),
      .evict_pbuf_fill          (evict_pbuf_fill),
      .evict_haz_fill_done_valid(evict_haz_fill_done_valid),
      .haz_evict_fill_done_ready(haz_evict_fill_done_ready),
      .evict_haz_fill_done      (evict_haz_fill_done),
      .evict_epoch_enter_valid  (evict_epoch_enter_valid),
      .epoch_evict_enter_ready  (!haz_reader_enter),
      .epoch_evict_enter        (mem_front_reader_epoch),
      .evict_epoch_leave_valid  (evict_epoch_leave_valid),
      .epoch_evict_leave_ready  (!haz_reader_leave),
      .evict_epoch_leave        (evict_epoch_leave),
      .evict_csr_stat           (evict_csr_stat),
      .evict_top_idle           (evict_top_idle)
  );

  // Reader epochs: the hazard table first, fills in the cycles it leaves
  assign front_mem_reader_enter = haz_reader_enter || evict_epoch_enter_valid;
  assign front_mem_reader_leave = haz_reader_leave || evict_epoch_leave_valid;
  assign front_mem_reader_leave_epoch = haz_reader_leave ? haz_reader_leave_epoch :
      evict_epoch_leave;

  // Jobs toward the memory cluster
  logic jobs_top_idle;

  rga_top_front_jobs jobs (
      .clk                 (clk),
      .rst_n               (rst_n),
      .top_jobs_time       (time_q),
      .read_jobs_valid     (read_build_valid),
      .read_jobs           (read_build),
      .read_jobs_stamp     (read_build_stamp),
      .evict_jobs_valid    (evict_build_valid),
      .jobs_evict_ready    (build_evict_ready),
      .evict_jobs          (evict_build),
      .front_mem_read_valid(front_mem_read_valid),
      .mem_front_read_ready(mem_front_read_ready),
      .front_mem_read      (front_mem_read),
      .jobs_top_idle       (jobs_top_idle)
  );

  // Commands
  rga_top_front_cmd #(
      .CFG(CFG)
  ) cmd (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .csr_cfg                  (csr_cfg),
      .csr_cmd_valid            (csr_cmd_valid),
      .cmd_csr_ready            (cmd_csr_ready),
      .csr_cmd                  (csr_cmd),
      .cmd_csr_done             (cmd_csr_done),
      .top_cmd_idle             (top_cmd_idle),
      .map_cmd_ready            (map_top_ready),
      .cmd_top_block            (cmd_top_block),
      .cmd_top_meta             (cmd_top_meta),
      .cmd_top_clear            (cmd_top_clear),
      .front_mem_alloc_init     (front_mem_alloc_init),
      .mem_front_alloc_busy     (mem_front_alloc_busy),
      .cmd_haz_zero_valid       (cmd_haz_zero_valid),
      .haz_cmd_zero_ready       (haz_cmd_zero_ready),
      .cmd_haz_zero_page        (cmd_haz_zero_page),
      .evict_cmd_zero_credit    (evict_cmd_zero_credit),
      .cmd_evict_zero_issue     (cmd_evict_zero_issue),
      .evict_cmd_zero_done      (evict_cmd_zero_done),
      .evict_cmd_commit_busy    (evict_cmd_commit_busy),
      .poison_cmd_open          (poison_cmd_open),
      .cmd_pbuf_flush_start     (cmd_pbuf_flush_start),
      .cmd_pbuf_invalidate_start(cmd_pbuf_invalidate_start),
      .pbuf_cmd_flush_busy      (pbuf_cmd_flush_busy),
      .pbuf_cmd_invalidate_busy (pbuf_cmd_invalidate_busy),
      .cmd_map_scan_start       (cmd_map_scan_start),
      .cmd_map_scan_mode        (cmd_map_scan_mode),
      .map_cmd_scan_busy        (map_cmd_scan_busy),
      .cmd_meta_write_valid     (cmd_meta_write_valid),
      .meta_cmd_write_ready     (meta_cmd_write_ready),
      .cmd_meta_write           (cmd_meta_write),
      .meta_cmd_done_valid      (meta_cmd_done_valid)
  );

  // Idle and statistics
  assign top_cmd_idle = !host_top_busy && !haz_top_busy && map_top_idle && mapq_top_empty &&
      read_top_idle && evict_top_idle && jobs_top_idle && poison_top_idle && !haz_read_valid_a &&
      !haz_op_valid_a &&
      !pbuf_read_rsp_valid_c && !read_host_frame_valid;

  // A frame marked by a conversion keeps the block busy until its eviction
  // ends. Init does not wait for it, because it drops every frame.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_top_idle <= 1'b0;
      front_csr_stat <= '0;
    end else begin
      front_top_idle <= top_cmd_idle && !convert_b_q && !pbuf_top_marked;
      front_csr_stat <= read_csr_stat | evict_csr_stat;
    end
  end

endmodule
