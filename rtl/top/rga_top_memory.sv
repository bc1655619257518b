// Memory side of the block: the slab allocator, the job dispatcher, one
// scheduler with read-side integrity and ECC fetch per subchannel and the
// LZ4 decoder pool. Read and fill jobs take a ticket that follows them to the
// decoder, raw chunks are cut into lines beside each subchannel, and decoded
// lines are merged onto the host and fill outputs of the front end.
module rga_top_memory
  import rga_pkg::*;
  import rga_chan_pkg::*;
  import rga_integ_pkg::*;
  import rga_alloc_pkg::*;
  import rga_top_memory_pkg::*;
#(
    parameter  rga_cfg_t    CFG             = CFG_DEFAULT,
    localparam int unsigned SUBS            = CFG.subchannels,
    localparam int unsigned LZ4_SLOTS       = CFG.lz4_decoders,
    localparam int unsigned DEFLATE_SLOTS   = CFG.deflate_decoders * CFG.deflate_lanes,
    localparam int unsigned SOURCES         = LZ4_SLOTS + SUBS + 1,
    localparam int unsigned LZ4_INDEX_WIDTH = (LZ4_SLOTS > 1) ? $clog2(LZ4_SLOTS) : 1
) (
    input  logic                        clk,
    input  logic                        rst_n,
    // Registers and status
    input  rga_csr_pkg::csr_cfg_t       csr_cfg,
    input  latency_t                    csr_mem_latency,
    output logic                        mem_top_ready,
    output logic                        mem_top_idle,
    input  logic                        front_mem_alloc_init,
    output logic                        mem_front_alloc_busy,
    output stripe_addr_t                mem_csr_free_stripes        [SUBS],
    output logic                        mem_csr_capacity_low,
    output logic                        mem_csr_node_valid,
    output rga_alloc_pkg::node_event_t  mem_csr_node,
    output logic                        mem_csr_list_error,
    output rga_csr_pkg::csr_err_incr_t  mem_csr_err,
    output rga_csr_pkg::csr_log_event_t mem_csr_log,
    // Read and fill jobs and their lines
    input  logic                        front_mem_read_valid,
    output logic                        mem_front_read_ready,
    input  rga_top_pkg::top_read_req_t  front_mem_read,
    output logic                        mem_front_line_valid,
    output dec_line_t                   mem_front_line,
    output logic                        mem_front_fill_valid,
    input  logic                        front_mem_fill_ready,
    output rga_lzd_pkg::lzd_fill_line_t mem_front_fill,
    // Map-table stripes
    input  logic                        front_mem_meta_read_valid   [SUBS],
    output logic                        mem_front_meta_read_ready   [SUBS],
    input  chan_meta_read_t             front_mem_meta_read         [SUBS],
    output logic                        mem_front_meta_rsp_valid    [SUBS],
    input  logic                        front_mem_meta_rsp_ready    [SUBS],
    output chan_meta_rsp_t              mem_front_meta_rsp          [SUBS],
    input  logic                        front_mem_meta_write_valid  [SUBS],
    output logic                        mem_front_meta_write_ready  [SUBS],
    input  stripe_write_t               front_mem_meta_write        [SUBS],
    output logic                        mem_front_meta_done_valid   [SUBS],
    output chan_write_done_t            mem_front_meta_done         [SUBS],
    // Map-table check on the shared RS decoder
    input  logic                        front_mem_rsdec_valid,
    output logic                        mem_front_rsdec_ready,
    input  rs_request_t                 front_mem_rsdec_request,
    output logic                        mem_front_rsdec_valid,
    output rs_result_t                  mem_front_rsdec_result,
    // Slabs and readers
    input  logic                        front_mem_free_valid,
    output logic                        mem_front_free_ready,
    input  slab_free_t                  front_mem_free,
    input  logic                        front_mem_reader_enter,
    output epoch_t                      mem_front_reader_epoch,
    input  logic                        front_mem_reader_leave,
    input  epoch_t                      front_mem_reader_leave_epoch,
    output logic                        mem_front_retry,
    output logic                        mem_front_poison_valid,
    input  logic                        front_mem_poison_ready,
    output rga_top_pkg::top_poison_t    mem_front_poison,
    // Slab requests and eviction stripes
    input  logic                        comp_mem_slab_valid,
    output logic                        mem_comp_slab_ready,
    input  slab_req_t                   comp_mem_slab,
    output logic                        mem_comp_grant_valid,
    input  logic                        comp_mem_grant_ready,
    output slab_grant_t                 mem_comp_grant,
    input  logic                        comp_mem_write_valid        [SUBS],
    output logic                        mem_comp_write_ready        [SUBS],
    input  stripe_write_t               comp_mem_write              [SUBS],
    output logic                        mem_comp_write_done_valid   [SUBS],
    output chan_write_done_t            mem_comp_write_done         [SUBS],
    // Stripe ports
    output logic                        stripe_cmd_valid            [SUBS],
    input  logic                        stripe_cmd_ready            [SUBS],
    output stripe_cmd_t                 stripe_cmd                  [SUBS],
    output stripe_data_t                stripe_cmd_wdata            [SUBS],
    input  logic                        stripe_rsp_valid            [SUBS],
    input  stripe_rsp_t                 stripe_rsp                  [SUBS]
);

  // Allocator ports, packed per subchannel
  logic [SUBS-1:0] alloc_chan_read_valid;
  logic [SUBS-1:0] alloc_chan_read_ready;
  chan_meta_read_t [SUBS-1:0] alloc_chan_read;
  logic [SUBS-1:0] chan_alloc_rsp_valid;
  logic [SUBS-1:0] chan_alloc_rsp_ready;
  chan_meta_rsp_t [SUBS-1:0] chan_alloc_rsp;
  logic [SUBS-1:0] chan_slice_rsp_valid;
  logic [SUBS-1:0] slice_chan_rsp_ready;
  chan_meta_rsp_t [SUBS-1:0] chan_slice_rsp;
  logic [SUBS-1:0] alloc_chan_write_valid;
  logic [SUBS-1:0] alloc_chan_write_ready;
  stripe_write_t [SUBS-1:0] alloc_chan_write;
  stripe_addr_t [SUBS-1:0] alloc_base;
  stripe_addr_t [SUBS-1:0] alloc_limit;
  free_count_t [SUBS-1:0] alloc_free_stripes;
  logic alloc_busy;

  // Dispatcher
  logic jobs_disp_valid;
  logic disp_jobs_ready;
  disp_req_t jobs_disp_req;
  logic [LZ4_SLOTS-1:0] lzd_disp_done;
  logic [DEFLATE_SLOTS-1:0] infl_disp_done;
  logic disp_xbar_lz4_valid;
  disp_assign_t disp_xbar_lz4;
  logic disp_xbar_deflate_valid;
  disp_assign_t disp_xbar_deflate;
  logic [SUBS-1:0] disp_chan_job_valid;
  logic [SUBS-1:0] disp_chan_job_ready;
  read_job_t [SUBS-1:0] disp_chan_job;
  logic [SUBS-1:0] sub_disp_park_release;
  stripe_count_t [SUBS-1:0] sub_disp_park_stripes;
  logic [SUBS-1:0] sub_disp_stripe_valid;
  disp_stripe_t [SUBS-1:0] sub_disp_stripe;

  // Jobs and decoders
  logic jobs_lzd_valid[LZ4_SLOTS];
  logic lzd_jobs_ready[LZ4_SLOTS];
  rga_lzd_pkg::lzd_job_t jobs_lzd_job[LZ4_SLOTS];
  logic [LZ4_SLOTS-1:0] jobs_lzd_open;
  ticket_t jobs_lzd_ticket[LZ4_SLOTS];
  logic jobs_deflate_valid;
  decoder_t jobs_deflate_slot;
  ticket_t jobs_deflate_ticket;
  ticket_entry_t jobs_deflate_entry;
  logic deflate_jobs_release;
  ticket_t deflate_jobs_ticket;
  ticket_t raw_jobs_ticket[SUBS];
  ticket_entry_t jobs_raw_entry[SUBS];
  logic raw_jobs_release[SUBS];
  ticket_t raw_jobs_release_ticket[SUBS];
  ticket_t sub_jobs_slab_ticket[SUBS];
  rd_slab_t jobs_sub_slab[SUBS];
  logic jobs_top_idle;

  // Integrity to decoders
  logic sub_turn_beat_valid[SUBS];
  logic sub_xbar_beat_valid[SUBS];
  logic xbar_sub_beat_ready[SUBS];
  dec_beat_t sub_xbar_beat[SUBS];
  rd_route_t sub_xbar_beat_route[SUBS];
  logic sub_xbar_verdict_valid[SUBS];
  seg_verdict_t sub_xbar_verdict[SUBS];
  rd_route_t sub_xbar_verdict_route[SUBS];
  logic xbar_lzd_beat_valid[LZ4_SLOTS];
  logic lzd_xbar_beat_ready[LZ4_SLOTS];
  dec_beat_t xbar_lzd_beat[LZ4_SLOTS];
  logic xbar_lzd_verdict_valid[LZ4_SLOTS];
  seg_verdict_t xbar_lzd_verdict[LZ4_SLOTS];
  logic [DEFLATE_SLOTS-1:0] deflate_xbar_open;
  ticket_t deflate_xbar_ticket[DEFLATE_SLOTS];
  logic xbar_infl_beat_valid[DEFLATE_SLOTS];
  logic infl_xbar_beat_ready[DEFLATE_SLOTS];
  dec_beat_t xbar_infl_beat[DEFLATE_SLOTS];
  logic xbar_infl_verdict_valid[DEFLATE_SLOTS];
  seg_verdict_t xbar_infl_verdict[DEFLATE_SLOTS];

  // Line sources: LZ4 decoders, raw builders, Deflate stand-in
  logic source_host_valid[SOURCES];
  logic host_source_ready[SOURCES];
  dec_line_t source_host_line[SOURCES];
  logic source_fill_valid[SOURCES];
  logic fill_source_ready[SOURCES];
  rga_lzd_pkg::lzd_fill_line_t source_fill_line[SOURCES];
  logic lines_top_idle;

  // Reports
  logic integ_csr_log_valid[SUBS];
  crc_log_t integ_csr_log[SUBS];
  logic ecc_status_fetch[SUBS];
  logic ecc_deflate_failing_valid[SUBS];
  ticket_t ecc_deflate_failing_ticket[SUBS];
  rga_integ_pkg::seg_index_t ecc_deflate_failing_seg[SUBS];
  logic sub_top_idle[SUBS];

  // Shared RS decoder: subchannels first, then the map-table check, the
  // free-list node check and scrub
  localparam int unsigned RS_USERS = SUBS + RS_USERS_EXTRA;

  logic [RS_USERS-1:0] user_rsdec_valid;
  logic [RS_USERS-1:0] rsdec_user_ready;
  rs_request_t [RS_USERS-1:0] user_rsdec_request;
  logic [RS_USERS-1:0] rsdec_user_valid;
  rs_result_t rsdec_user_result;

  // Poison requests
  logic ecc_top_poison_valid[SUBS];
  logic top_ecc_poison_ready[SUBS];
  ecc_poison_t ecc_top_poison[SUBS];
  logic poison_top_idle;

  // Allocator
  always_comb begin
    for (int sub = 0; sub < SUBS; sub++) begin
      alloc_base[sub] = stripe_addr_t'(csr_cfg.slab_base);
      alloc_limit[sub] = csr_cfg.slab_limit[sub];
      mem_csr_free_stripes[sub] = stripe_addr_t'(alloc_free_stripes[sub]);
    end
  end

  rga_alloc #(
      .CFG(CFG)
  ) alloc (
      .clk(clk),
      .rst_n(rst_n),
      .enc_alloc_req_valid(comp_mem_slab_valid),
      .enc_alloc_req_ready(mem_comp_slab_ready),
      .enc_alloc_req(comp_mem_slab),
      .alloc_enc_grant_valid(mem_comp_grant_valid),
      .alloc_enc_grant_ready(comp_mem_grant_ready),
      .alloc_enc_grant(mem_comp_grant),
      .commit_alloc_free_valid(front_mem_free_valid),
      .commit_alloc_free_ready(mem_front_free_ready),
      .commit_alloc_free(front_mem_free),
      .reader_alloc_enter(front_mem_reader_enter),
      .alloc_reader_epoch(mem_front_reader_epoch),
      .reader_alloc_leave(front_mem_reader_leave),
      .reader_alloc_leave_epoch(front_mem_reader_leave_epoch),
      .alloc_chan_read_valid(alloc_chan_read_valid),
      .alloc_chan_read_ready(alloc_chan_read_ready),
      .alloc_chan_read(alloc_chan_read),
      .chan_alloc_rsp_valid(chan_alloc_rsp_valid),
      .chan_alloc_rsp_ready(chan_alloc_rsp_ready),
      .chan_alloc_rsp(chan_alloc_rsp),
      .alloc_chan_write_valid(alloc_chan_write_valid),
      .alloc_chan_write_ready(alloc_chan_write_ready),
      .alloc_chan_write(alloc_chan_write),
      .csr_alloc_init(front_mem_alloc_init),
      .csr_alloc_base(alloc_base),
      .csr_alloc_limit(alloc_limit),
      .csr_alloc_low_water(free_count_t'(csr_cfg.capacity_low)),
      .alloc_csr_busy(alloc_busy),
      .alloc_csr_free_stripes(alloc_free_stripes),
      .alloc_csr_capacity_low(mem_csr_capacity_low),
      .alloc_csr_node_valid(mem_csr_node_valid),
      .alloc_csr_node(mem_csr_node),
      .alloc_csr_list_error(mem_csr_list_error),
      .alloc_rsdec_valid(user_rsdec_valid[SUBS+RS_USER_NODE]),
      .rsdec_alloc_ready(rsdec_user_ready[SUBS+RS_USER_NODE]),
      .alloc_rsdec_request(user_rsdec_request[SUBS+RS_USER_NODE]),
      .rsdec_alloc_valid(rsdec_user_valid[SUBS+RS_USER_NODE]),
      .rsdec_alloc_result(rsdec_user_result)
  );

  assign mem_front_alloc_busy = alloc_busy;

  // Tickets and decoder jobs
  rga_top_memory_jobs #(
      .CFG(CFG)
  ) jobs (
      .clk(clk),
      .rst_n(rst_n),
      .front_mem_read_valid(front_mem_read_valid),
      .mem_front_read_ready(mem_front_read_ready),
      .front_mem_read(front_mem_read),
      .jobs_disp_valid(jobs_disp_valid),
      .disp_jobs_ready(disp_jobs_ready),
      .jobs_disp_req(jobs_disp_req),
      .disp_xbar_lz4_valid(disp_xbar_lz4_valid),
      .disp_xbar_lz4(disp_xbar_lz4),
      .disp_xbar_deflate_valid(disp_xbar_deflate_valid),
      .disp_xbar_deflate(disp_xbar_deflate),
      .jobs_lzd_valid(jobs_lzd_valid),
      .lzd_jobs_ready(lzd_jobs_ready),
      .jobs_lzd_job(jobs_lzd_job),
      .jobs_lzd_open(jobs_lzd_open),
      .jobs_lzd_ticket(jobs_lzd_ticket),
      .jobs_disp_lzd_done(lzd_disp_done),
      .jobs_deflate_valid(jobs_deflate_valid),
      .jobs_deflate_slot(jobs_deflate_slot),
      .jobs_deflate_ticket(jobs_deflate_ticket),
      .jobs_deflate_entry(jobs_deflate_entry),
      .deflate_jobs_release(deflate_jobs_release),
      .deflate_jobs_ticket(deflate_jobs_ticket),
      .raw_jobs_ticket(raw_jobs_ticket),
      .jobs_raw_entry(jobs_raw_entry),
      .raw_jobs_release(raw_jobs_release),
      .raw_jobs_release_ticket(raw_jobs_release_ticket),
      .sub_jobs_slab_ticket(sub_jobs_slab_ticket),
      .jobs_sub_slab(jobs_sub_slab),
      .jobs_top_idle(jobs_top_idle)
  );

  // Dispatcher
  rga_chan_dispatch #(
      .CFG(CFG),
      .LZ4_QUEUED(1'b1),
      .PARK_STRIPES(PARK_STRIPES),
      .PARK_JOBS(PARK_JOBS)
  ) dispatch (
      .clk(clk),
      .rst_n(rst_n),
      .disp_host_time(),
      .csr_disp_latency(csr_mem_latency),
      .map_disp_valid(jobs_disp_valid),
      .map_disp_ready(disp_jobs_ready),
      .map_disp_req(jobs_disp_req),
      .lzd_disp_done(lzd_disp_done),
      .infl_disp_done(infl_disp_done),
      .disp_xbar_lz4_valid(disp_xbar_lz4_valid),
      .disp_xbar_lz4(disp_xbar_lz4),
      .disp_xbar_deflate_valid(disp_xbar_deflate_valid),
      .disp_xbar_deflate(disp_xbar_deflate),
      .disp_chan_job_valid(disp_chan_job_valid),
      .disp_chan_job_ready(disp_chan_job_ready),
      .disp_chan_job(disp_chan_job),
      .chan_disp_park_release(sub_disp_park_release),
      .chan_disp_park_stripes(sub_disp_park_stripes),
      .chan_disp_stripe_valid(sub_disp_stripe_valid),
      .chan_disp_stripe(sub_disp_stripe)
  );

  // Subchannels
  for (genvar sub = 0; sub < SUBS; sub++) begin : g_sub
    rga_top_memory_sub #(
        .SUB(sub_t'(sub)),
        .LZ4_SLOTS(LZ4_SLOTS)
    ) slice (
        .clk(clk),
        .rst_n(rst_n),
        .csr_sub_erased(csr_cfg.erased_device[sub]),
        .disp_chan_job_valid(disp_chan_job_valid[sub]),
        .disp_chan_job_ready(disp_chan_job_ready[sub]),
        .disp_chan_job(disp_chan_job[sub]),
        .jobs_sub_lzd_open(jobs_lzd_open),
        .jobs_sub_lzd_ticket(jobs_lzd_ticket),
        .sub_disp_park_release(sub_disp_park_release[sub]),
        .sub_disp_park_stripes(sub_disp_park_stripes[sub]),
        .sub_disp_stripe_valid(sub_disp_stripe_valid[sub]),
        .sub_disp_stripe(sub_disp_stripe[sub]),
        .comp_mem_write_valid(comp_mem_write_valid[sub]),
        .mem_comp_write_ready(mem_comp_write_ready[sub]),
        .comp_mem_write(comp_mem_write[sub]),
        .mem_comp_write_done_valid(mem_comp_write_done_valid[sub]),
        .mem_comp_write_done(mem_comp_write_done[sub]),
        .front_mem_meta_read_valid(front_mem_meta_read_valid[sub]),
        .mem_front_meta_read_ready(mem_front_meta_read_ready[sub]),
        .front_mem_meta_read(front_mem_meta_read[sub]),
        .mem_front_meta_rsp_valid(mem_front_meta_rsp_valid[sub]),
        .front_mem_meta_rsp_ready(front_mem_meta_rsp_ready[sub]),
        .mem_front_meta_rsp(mem_front_meta_rsp[sub]),
        .front_mem_meta_write_valid(front_mem_meta_write_valid[sub]),
        .mem_front_meta_write_ready(mem_front_meta_write_ready[sub]),
        .front_mem_meta_write(front_mem_meta_write[sub]),
        .mem_front_meta_done_valid(mem_front_meta_done_valid[sub]),
        .mem_front_meta_done(mem_front_meta_done[sub]),
        .alloc_chan_read_valid(alloc_chan_read_valid[sub]),
        .alloc_chan_read_ready(alloc_chan_read_ready[sub]),
        .alloc_chan_read(alloc_chan_read[sub]),
        .chan_alloc_rsp_valid(chan_slice_rsp_valid[sub]),
        .chan_alloc_rsp_ready(slice_chan_rsp_ready[sub]),
        .chan_alloc_rsp(chan_slice_rsp[sub]),
        .alloc_chan_write_valid(alloc_chan_write_valid[sub]),
        .alloc_chan_write_ready(alloc_chan_write_ready[sub]),
        .alloc_chan_write(alloc_chan_write[sub]),
        .stripe_cmd_valid(stripe_cmd_valid[sub]),
        .stripe_cmd_ready(stripe_cmd_ready[sub]),
        .stripe_cmd(stripe_cmd[sub]),
        .stripe_cmd_wdata(stripe_cmd_wdata[sub]),
        .stripe_rsp_valid(stripe_rsp_valid[sub]),
        .stripe_rsp(stripe_rsp[sub]),
        .sub_xbar_beat_valid(sub_turn_beat_valid[sub]),
        .xbar_sub_beat_ready(xbar_sub_beat_ready[sub]),
        .sub_xbar_beat(sub_xbar_beat[sub]),
        .sub_xbar_beat_route(sub_xbar_beat_route[sub]),
        .sub_xbar_verdict_valid(sub_xbar_verdict_valid[sub]),
        .sub_xbar_verdict(sub_xbar_verdict[sub]),
        .sub_xbar_verdict_route(sub_xbar_verdict_route[sub]),
        .raw_jobs_ticket(raw_jobs_ticket[sub]),
        .jobs_raw_entry(jobs_raw_entry[sub]),
        .raw_jobs_release(raw_jobs_release[sub]),
        .raw_jobs_release_ticket(raw_jobs_release_ticket[sub]),
        .sub_jobs_slab_ticket(sub_jobs_slab_ticket[sub]),
        .jobs_sub_slab(jobs_sub_slab[sub]),
        .raw_host_line_valid(source_host_valid[LZ4_SLOTS+sub]),
        .host_raw_line_ready(host_source_ready[LZ4_SLOTS+sub]),
        .raw_host_line(source_host_line[LZ4_SLOTS+sub]),
        .raw_fill_line_valid(source_fill_valid[LZ4_SLOTS+sub]),
        .fill_raw_line_ready(fill_source_ready[LZ4_SLOTS+sub]),
        .raw_fill_line(source_fill_line[LZ4_SLOTS+sub]),
        .integ_csr_log_valid(integ_csr_log_valid[sub]),
        .integ_csr_log(integ_csr_log[sub]),
        .ecc_status_fetch(ecc_status_fetch[sub]),
        .ecc_deflate_failing_valid(ecc_deflate_failing_valid[sub]),
        .ecc_deflate_failing_ticket(ecc_deflate_failing_ticket[sub]),
        .ecc_deflate_failing_seg(ecc_deflate_failing_seg[sub]),
        .ecc_top_poison_valid(ecc_top_poison_valid[sub]),
        .top_ecc_poison_ready(top_ecc_poison_ready[sub]),
        .ecc_top_poison(ecc_top_poison[sub]),
        .sub_rsdec_valid(user_rsdec_valid[sub]),
        .rsdec_sub_ready(rsdec_user_ready[sub]),
        .sub_rsdec_request(user_rsdec_request[sub]),
        .rsdec_sub_valid(rsdec_user_valid[sub]),
        .rsdec_sub_result(rsdec_user_result),
        .sub_top_idle(sub_top_idle[sub])
    );
  end

  // Shared RS decoder
  assign user_rsdec_valid[SUBS+RS_USER_MAP] = front_mem_rsdec_valid;
  assign mem_front_rsdec_ready = rsdec_user_ready[SUBS+RS_USER_MAP];
  assign user_rsdec_request[SUBS+RS_USER_MAP] = front_mem_rsdec_request;
  assign mem_front_rsdec_valid = rsdec_user_valid[SUBS+RS_USER_MAP];
  assign mem_front_rsdec_result = rsdec_user_result;

  // Patrol scrub has no requests yet
  assign user_rsdec_valid[SUBS+RS_USER_SCRUB] = 1'b0;
  assign user_rsdec_request[SUBS+RS_USER_SCRUB] = '0;

  rga_integ_rsdec_share #(
      .REQUESTERS(RS_USERS)
  ) rsdec (
      .clk(clk),
      .rst_n(rst_n),
      .user_rsdec_valid(user_rsdec_valid),
      .rsdec_user_ready(rsdec_user_ready),
      .user_rsdec_request(user_rsdec_request),
      .rsdec_user_valid(rsdec_user_valid),
      .rsdec_user_result(rsdec_user_result)
  );

  // An LZ4 decoder can hold a second job, whose beats may reach the
  // crossbar first. A beat goes on only once its job is the decoder's open
  // one, and until then it waits in its subchannel's park buffer.
  always_comb begin
    for (int sub = 0; sub < SUBS; sub++) begin
      logic [LZ4_INDEX_WIDTH-1:0] decoder;
      decoder = LZ4_INDEX_WIDTH'(sub_xbar_beat_route[sub].decoder);
      sub_xbar_beat_valid[sub] = sub_turn_beat_valid[sub] && (sub_xbar_beat_route[sub].deflate ||
          (jobs_lzd_open[decoder] && (jobs_lzd_ticket[decoder] ==
          ticket_t'(sub_xbar_beat_route[sub].tag))));
    end
  end

  // Free-list responses reach the allocator through a register slice
  for (genvar sub = 0; sub < SUBS; sub++) begin : g_alloc_rsp
    rga_top_skid #(
        .data_t(chan_meta_rsp_t)
    ) rsp_slice (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(chan_slice_rsp_valid[sub]),
        .in_ready(slice_chan_rsp_ready[sub]),
        .in_data(chan_slice_rsp[sub]),
        .out_valid(chan_alloc_rsp_valid[sub]),
        .out_ready(chan_alloc_rsp_ready[sub]),
        .out_data(chan_alloc_rsp[sub])
    );
  end

  // Crossbar and LZ4 decoders
  rga_top_memory_xbar #(
      .CFG(CFG)
  ) xbar (
      .clk(clk),
      .rst_n(rst_n),
      .sub_xbar_beat_valid(sub_xbar_beat_valid),
      .xbar_sub_beat_ready(xbar_sub_beat_ready),
      .sub_xbar_beat(sub_xbar_beat),
      .sub_xbar_beat_route(sub_xbar_beat_route),
      .sub_xbar_verdict_valid(sub_xbar_verdict_valid),
      .sub_xbar_verdict(sub_xbar_verdict),
      .sub_xbar_verdict_route(sub_xbar_verdict_route),
      .jobs_lzd_open(jobs_lzd_open),
      .jobs_lzd_ticket(jobs_lzd_ticket),
      .xbar_lzd_beat_valid(xbar_lzd_beat_valid),
      .lzd_xbar_beat_ready(lzd_xbar_beat_ready),
      .xbar_lzd_beat(xbar_lzd_beat),
      .xbar_lzd_verdict_valid(xbar_lzd_verdict_valid),
      .xbar_lzd_verdict(xbar_lzd_verdict),
      .deflate_xbar_open(deflate_xbar_open),
      .deflate_xbar_ticket(deflate_xbar_ticket),
      .xbar_infl_beat_valid(xbar_infl_beat_valid),
      .infl_xbar_beat_ready(infl_xbar_beat_ready),
      .xbar_infl_beat(xbar_infl_beat),
      .xbar_infl_verdict_valid(xbar_infl_verdict_valid),
      .xbar_infl_verdict(xbar_infl_verdict)
  );

  for (genvar slot = 0; slot < LZ4_SLOTS; slot++) begin : g_lzd
    rga_lzd lzd (
        .clk(clk),
        .rst_n(rst_n),
        .disp_lzd_job_valid(jobs_lzd_valid[slot]),
        .lzd_disp_job_ready(lzd_jobs_ready[slot]),
        .disp_lzd_job(jobs_lzd_job[slot]),
        .integ_lzd_beat_valid(xbar_lzd_beat_valid[slot]),
        .lzd_integ_beat_ready(lzd_xbar_beat_ready[slot]),
        .integ_lzd_beat(xbar_lzd_beat[slot]),
        .integ_lzd_verdict_valid(xbar_lzd_verdict_valid[slot]),
        .integ_lzd_verdict(xbar_lzd_verdict[slot]),
        .lzd_host_line_valid(source_host_valid[slot]),
        .host_lzd_line_ready(host_source_ready[slot]),
        .lzd_host_line(source_host_line[slot]),
        .lzd_pbuf_fill_valid(source_fill_valid[slot]),
        .pbuf_lzd_fill_ready(fill_source_ready[slot]),
        .lzd_pbuf_fill(source_fill_line[slot])
    );
  end

  // Deflate decoder pool
  rga_csr_pkg::csr_incr_t deflate_csr_format_incr;

  rga_top_memory_deflate #(
      .CFG(CFG)
  ) deflate (
      .clk(clk),
      .rst_n(rst_n),
      .jobs_deflate_valid(jobs_deflate_valid),
      .jobs_deflate_slot(jobs_deflate_slot),
      .jobs_deflate_ticket(jobs_deflate_ticket),
      .jobs_deflate_entry(jobs_deflate_entry),
      .deflate_xbar_open(deflate_xbar_open),
      .deflate_xbar_ticket(deflate_xbar_ticket),
      .xbar_infl_beat_valid(xbar_infl_beat_valid),
      .infl_xbar_beat_ready(infl_xbar_beat_ready),
      .xbar_infl_beat(xbar_infl_beat),
      .xbar_infl_verdict_valid(xbar_infl_verdict_valid),
      .xbar_infl_verdict(xbar_infl_verdict),
      .ecc_deflate_failing_valid(ecc_deflate_failing_valid),
      .ecc_deflate_failing_ticket(ecc_deflate_failing_ticket),
      .ecc_deflate_failing_seg(ecc_deflate_failing_seg),
      .deflate_disp_done(infl_disp_done),
      .deflate_jobs_release(deflate_jobs_release),
      .deflate_jobs_ticket(deflate_jobs_ticket),
      .deflate_host_line_valid(source_host_valid[SOURCES-1]),
      .host_deflate_line_ready(host_source_ready[SOURCES-1]),
      .deflate_host_line(source_host_line[SOURCES-1]),
      .deflate_fill_line_valid(source_fill_valid[SOURCES-1]),
      .fill_deflate_line_ready(fill_source_ready[SOURCES-1]),
      .deflate_fill_line(source_fill_line[SOURCES-1]),
      .deflate_csr_format_incr(deflate_csr_format_incr)
  );

  // Poison requests of the error paths
  rga_top_memory_poison #(
      .CFG(CFG)
  ) poison (
      .clk(clk),
      .rst_n(rst_n),
      .jobs_poison_accept(front_mem_read_valid && mem_front_read_ready),
      .jobs_poison_ticket(ticket_t'(jobs_disp_req.job.tag)),
      .jobs_poison_tag(front_mem_read.decode.tag),
      .jobs_poison_kind(front_mem_read.decode.kind),
      .jobs_poison_frame(front_mem_read.decode.frame),
      .ecc_top_poison_valid(ecc_top_poison_valid),
      .top_ecc_poison_ready(top_ecc_poison_ready),
      .ecc_top_poison(ecc_top_poison),
      .mem_front_poison_valid(mem_front_poison_valid),
      .front_mem_poison_ready(front_mem_poison_ready),
      .mem_front_poison(mem_front_poison),
      .poison_top_idle(poison_top_idle)
  );

  // Line outputs
  rga_top_memory_lines #(
      .CFG(CFG)
  ) lines (
      .clk(clk),
      .rst_n(rst_n),
      .source_host_valid(source_host_valid),
      .host_source_ready(host_source_ready),
      .source_host_line(source_host_line),
      .source_fill_valid(source_fill_valid),
      .fill_source_ready(fill_source_ready),
      .source_fill_line(source_fill_line),
      .mem_front_line_valid(mem_front_line_valid),
      .mem_front_line(mem_front_line),
      .mem_front_fill_valid(mem_front_fill_valid),
      .front_mem_fill_ready(front_mem_fill_ready),
      .mem_front_fill(mem_front_fill),
      .lines_top_idle(lines_top_idle)
  );

  // Reports
  rga_top_memory_status #(
      .CFG(CFG)
  ) status (
      .clk(clk),
      .rst_n(rst_n),
      .integ_csr_log_valid(integ_csr_log_valid),
      .integ_csr_log(integ_csr_log),
      .ecc_status_fetch(ecc_status_fetch),
      .alloc_csr_busy(alloc_busy),
      .alloc_csr_free_stripes(alloc_free_stripes),
      .jobs_top_idle(jobs_top_idle && poison_top_idle),
      .lines_top_idle(lines_top_idle),
      .sub_top_idle(sub_top_idle),
      .infl_csr_format_incr(deflate_csr_format_incr),
      .mem_csr_err(mem_csr_err),
      .mem_csr_log(mem_csr_log),
      .mem_front_retry(mem_front_retry),
      .mem_top_ready(mem_top_ready),
      .mem_top_idle(mem_top_idle)
  );

endmodule
