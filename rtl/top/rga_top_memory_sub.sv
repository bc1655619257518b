// One subchannel of the memory side: its scheduler, read-side integrity,
// error path and raw-line builder. Stripes of a read job leave the scheduler
// with the job beside every beat, so the job goes to integrity together with
// its first beat, along with its slab from the ticket table. An LZ4 read
// queued behind its decoder's open job is parked in a buffer of its own
// until the decoder opens it, so the jobs behind it pass. A corrected job,
// a parked job and a scheduler job take the integrity input one whole job
// at a time. Integrity output for raw jobs stays here, and everything else
// goes to the decoder crossbar. Write completions are sorted by kind.
module rga_top_memory_sub
  import rga_pkg::*;
  import rga_chan_pkg::*;
  import rga_integ_pkg::*;
  import rga_top_memory_pkg::*;
#(
    parameter sub_t SUB = '0,
    parameter int unsigned LZ4_SLOTS = 2,
    localparam int unsigned LZ4_INDEX_WIDTH = (LZ4_SLOTS > 1) ? $clog2(LZ4_SLOTS) : 1
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    // ERASED_DEVICE of this subchannel
    input  rga_csr_pkg::erased_device_t                 csr_sub_erased,
    // Read jobs from the dispatcher
    input  logic                                        disp_chan_job_valid,
    output logic                                        disp_chan_job_ready,
    input  read_job_t                                   disp_chan_job,
    // Open job of every LZ4 decoder
    input  logic                        [LZ4_SLOTS-1:0] jobs_sub_lzd_open,
    input  ticket_t                                     jobs_sub_lzd_ticket       [LZ4_SLOTS],
    // Park room of a queued read given back to the dispatcher
    output logic                                        sub_disp_park_release,
    output stripe_count_t                               sub_disp_park_stripes,
    // Stripes of decoder jobs leaving the scheduler, for the pools' backlogs
    output logic                                        sub_disp_stripe_valid,
    output disp_stripe_t                                sub_disp_stripe,
    // Eviction stripes
    input  logic                                        comp_mem_write_valid,
    output logic                                        mem_comp_write_ready,
    input  stripe_write_t                               comp_mem_write,
    output logic                                        mem_comp_write_done_valid,
    output chan_write_done_t                            mem_comp_write_done,
    // Map-table stripes
    input  logic                                        front_mem_meta_read_valid,
    output logic                                        mem_front_meta_read_ready,
    input  chan_meta_read_t                             front_mem_meta_read,
    output logic                                        mem_front_meta_rsp_valid,
    input  logic                                        front_mem_meta_rsp_ready,
    output chan_meta_rsp_t                              mem_front_meta_rsp,
    input  logic                                        front_mem_meta_write_valid,
    output logic                                        mem_front_meta_write_ready,
    input  stripe_write_t                               front_mem_meta_write,
    output logic                                        mem_front_meta_done_valid,
    output chan_write_done_t                            mem_front_meta_done,
    // Free-list stripes
    input  logic                                        alloc_chan_read_valid,
    output logic                                        alloc_chan_read_ready,
    input  chan_meta_read_t                             alloc_chan_read,
    output logic                                        chan_alloc_rsp_valid,
    input  logic                                        chan_alloc_rsp_ready,
    output chan_meta_rsp_t                              chan_alloc_rsp,
    input  logic                                        alloc_chan_write_valid,
    output logic                                        alloc_chan_write_ready,
    input  stripe_write_t                               alloc_chan_write,
    // Stripe port
    output logic                                        stripe_cmd_valid,
    input  logic                                        stripe_cmd_ready,
    output stripe_cmd_t                                 stripe_cmd,
    output stripe_data_t                                stripe_cmd_wdata,
    input  logic                                        stripe_rsp_valid,
    input  stripe_rsp_t                                 stripe_rsp,
    // Decoder beats and verdicts of LZ4 and Deflate jobs
    output logic                                        sub_xbar_beat_valid,
    input  logic                                        xbar_sub_beat_ready,
    output dec_beat_t                                   sub_xbar_beat,
    output rd_route_t                                   sub_xbar_beat_route,
    output logic                                        sub_xbar_verdict_valid,
    output seg_verdict_t                                sub_xbar_verdict,
    output rd_route_t                                   sub_xbar_verdict_route,
    // Raw jobs
    output ticket_t                                     raw_jobs_ticket,
    input  ticket_entry_t                               jobs_raw_entry,
    output logic                                        raw_jobs_release,
    output ticket_t                                     raw_jobs_release_ticket,
    // Slab of the job entering integrity
    output ticket_t                                     sub_jobs_slab_ticket,
    input  rd_slab_t                                    jobs_sub_slab,
    output logic                                        raw_host_line_valid,
    input  logic                                        host_raw_line_ready,
    output dec_line_t                                   raw_host_line,
    output logic                                        raw_fill_line_valid,
    input  logic                                        fill_raw_line_ready,
    output rga_lzd_pkg::lzd_fill_line_t                 raw_fill_line,
    // Errors and activity
    output logic                                        integ_csr_log_valid,
    output crc_log_t                                    integ_csr_log,
    output logic                                        ecc_status_fetch,
    output logic                                        ecc_deflate_failing_valid,
    output ticket_t                                     ecc_deflate_failing_ticket,
    output seg_index_t                                  ecc_deflate_failing_seg,
    output logic                                        ecc_top_poison_valid,
    input  logic                                        top_ecc_poison_ready,
    output ecc_poison_t                                 ecc_top_poison,
    // Shared RS decoder
    output logic                                        sub_rsdec_valid,
    input  logic                                        rsdec_sub_ready,
    output rs_request_t                                 sub_rsdec_request,
    input  logic                                        rsdec_sub_valid,
    input  rs_result_t                                  rsdec_sub_result,
    output logic                                        sub_top_idle
);

  // Scheduler output
  logic chan_integ_valid;
  logic chan_integ_ready;
  stripe_beat_t chan_integ_beat;
  read_job_t chan_integ_job;
  logic chan_write_done_valid;
  chan_write_done_t chan_write_done;

  // Integrity input: scheduler jobs, parked jobs, or a corrected job sent
  // again
  typedef enum logic [1:0] {
    OWNER_NONE   = 2'd0,
    OWNER_CHAN   = 2'd1,
    OWNER_PARK   = 2'd2,
    OWNER_RESEND = 2'd3
  } owner_e;

  logic [LZ4_INDEX_WIDTH-1:0] chan_decoder;
  logic chan_lz4;
  logic chan_open;
  logic chan_new;
  logic chan_park_new;
  logic chan_wait;
  logic chan_to_park;
  logic chan_offer;
  logic chan_raw;
  logic chan_raw_wait;
  logic [1:0] raw_jobs;
  logic [1:0] raw_inflight_q;
  logic raw_enter;
  logic raw_taken;
  owner_e owner_q;
  owner_e owner;
  logic src_valid;
  logic src_ready;
  stripe_beat_t src_beat;
  read_job_t src_job;
  rd_pass_t src_pass;
  logic resend_valid;
  logic resend_ready;
  stripe_beat_t resend_beat;
  read_job_t resend_job;
  logic resend_hold;

  // Park buffer
  logic parking_q;
  logic park_in_ready;
  logic park_beat_valid;
  logic park_beat_ready;
  stripe_beat_t park_beat;
  logic park_job_in_ready;
  logic park_job_valid;
  read_job_t park_job;
  logic [LZ4_INDEX_WIDTH-1:0] park_decoder;
  logic park_open;
  logic park_start;
  logic park_done;
  logic pass_done;

  // Integrity ports
  logic link_job_valid;
  logic link_job_ready;
  logic link_beat_valid;
  logic link_beat_ready;
  logic job_sent_q;
  logic integ_beat_valid;
  logic integ_beat_ready;
  dec_beat_t integ_beat;
  rd_route_t integ_beat_route;
  logic integ_verdict_valid;
  seg_verdict_t integ_verdict;
  rd_route_t integ_verdict_route;
  logic beat_raw;
  logic verdict_raw;
  logic raw_beat_ready;

  // Error path
  logic integ_status_valid;
  logic integ_status_ready;
  rd_status_t integ_status;
  logic fix_req_valid;
  logic fix_req_ready;
  fix_req_t fix_req;
  logic fix_codeword_valid;
  logic fix_codeword_ready;
  logic [RS_SYMBOLS*8-1:0] fix_codeword;
  logic fix_beat_valid;
  logic fix_beat_ready;
  fix_beat_t fix_beat;
  logic crc_log_valid;
  crc_log_t crc_log;
  logic ecc_log_valid;
  logic ecc_log_ready;
  crc_log_t ecc_log;
  logic integ_ecc_fetch_valid;
  logic ecc_integ_fetch_ready;
  ecc_fetch_t integ_ecc_fetch;
  logic ecc_chan_req_valid;
  logic chan_ecc_req_ready;
  chan_ecc_req_t ecc_chan_req;
  logic ecc_chan_req_legacy;
  logic chan_ecc_beat_valid;
  logic ecc_chan_beat_ready;
  stripe_beat_t chan_ecc_beat;
  chan_ecc_req_t chan_ecc_job;
  logic ecc_top_idle;

  // Activity
  logic [PENDING_WIDTH-1:0] pending_q;
  logic [2:0] pending_up;
  logic [1:0] pending_down;

  rga_chan chan (
      .clk(clk),
      .rst_n(rst_n),
      .disp_chan_job_valid(disp_chan_job_valid),
      .disp_chan_job_ready(disp_chan_job_ready),
      .disp_chan_job(disp_chan_job),
      .integ_chan_ecc_valid(ecc_chan_req_valid),
      .integ_chan_ecc_ready(chan_ecc_req_ready),
      .integ_chan_ecc_req(ecc_chan_req),
      .map_chan_read_valid(front_mem_meta_read_valid),
      .map_chan_read_ready(mem_front_meta_read_ready),
      .map_chan_read(front_mem_meta_read),
      .map_chan_write_valid(front_mem_meta_write_valid),
      .map_chan_write_ready(mem_front_meta_write_ready),
      .map_chan_write(front_mem_meta_write),
      .alloc_chan_read_valid(alloc_chan_read_valid),
      .alloc_chan_read_ready(alloc_chan_read_ready),
      .alloc_chan_read(alloc_chan_read),
      .alloc_chan_write_valid(alloc_chan_write_valid),
      .alloc_chan_write_ready(alloc_chan_write_ready),
      .alloc_chan_write(alloc_chan_write),
      .integ_chan_write_valid(comp_mem_write_valid),
      .integ_chan_write_ready(mem_comp_write_ready),
      .integ_chan_write(comp_mem_write),
      .scrub_chan_job_valid(1'b0),
      .scrub_chan_job_ready(),
      .scrub_chan_job('0),
      .scrub_chan_write_valid(1'b0),
      .scrub_chan_write_ready(),
      .scrub_chan_write('0),
      .stripe_cmd_valid(stripe_cmd_valid),
      .stripe_cmd_ready(stripe_cmd_ready),
      .stripe_cmd(stripe_cmd),
      .stripe_cmd_wdata(stripe_cmd_wdata),
      .stripe_rsp_valid(stripe_rsp_valid),
      .stripe_rsp(stripe_rsp),
      .chan_integ_valid(chan_integ_valid),
      .chan_integ_ready(chan_integ_ready),
      .chan_integ_beat(chan_integ_beat),
      .chan_integ_job(chan_integ_job),
      .chan_integ_ecc_valid(chan_ecc_beat_valid),
      .chan_integ_ecc_ready(ecc_chan_beat_ready),
      .chan_integ_ecc_beat(chan_ecc_beat),
      .chan_integ_ecc_job(chan_ecc_job),
      .chan_map_rsp_valid(mem_front_meta_rsp_valid),
      .chan_map_rsp_ready(front_mem_meta_rsp_ready),
      .chan_map_rsp(mem_front_meta_rsp),
      .chan_alloc_rsp_valid(chan_alloc_rsp_valid),
      .chan_alloc_rsp_ready(chan_alloc_rsp_ready),
      .chan_alloc_rsp(chan_alloc_rsp),
      .chan_write_done_valid(chan_write_done_valid),
      .chan_write_done(chan_write_done)
  );

  // Queued LZ4 reads. The first stripe of an LZ4 job that its decoder has
  // not opened yet goes into the park buffer with all of its job's stripes,
  // and the scheduler output moves on. Its beats must not wait inside
  // integrity or at its input, where a correction resend of the open job
  // would queue behind them and neither job could finish.
  assign chan_decoder = LZ4_INDEX_WIDTH'(chan_integ_job.decoder);
  assign chan_lz4 = !chan_integ_job.decoder_deflate && (chan_integ_job.decoder != RAW_DECODER);
  assign chan_open = jobs_sub_lzd_open[chan_decoder] &&
      (jobs_sub_lzd_ticket[chan_decoder] == ticket_t'(chan_integ_job.tag));
  assign chan_new = chan_integ_valid && chan_integ_beat.first && !parking_q &&
      (owner_q != OWNER_CHAN);
  assign chan_park_new = chan_new && chan_lz4 && !chan_open && park_job_in_ready;
  assign chan_wait = chan_new && chan_lz4 && !chan_open && !park_job_in_ready;
  assign chan_to_park = chan_integ_valid && (parking_q || chan_park_new);
  assign chan_offer = chan_integ_valid && !chan_to_park && !chan_wait && !chan_raw_wait;

  // A raw job enters integrity only while the raw builder has a slot for it,
  // counting the raw jobs already inside. A raw job waiting at the integrity
  // output for a slot would hold back the resend that frees one.
  assign chan_raw = !chan_integ_job.decoder_deflate && (chan_integ_job.decoder == RAW_DECODER);
  assign chan_raw_wait = chan_new && chan_raw && ((3'(raw_jobs) + 3'(raw_inflight_q)) >= 3'(RAW_JOBS));
  assign raw_enter = (owner == OWNER_CHAN) && chan_raw && src_valid && src_ready && src_beat.first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raw_inflight_q <= '0;
    end else if (raw_enter != raw_taken) begin
      raw_inflight_q <= raw_enter ? raw_inflight_q + 1'b1 : raw_inflight_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parking_q <= 1'b0;
    end else if (chan_to_park && park_in_ready) begin
      parking_q <= !chan_integ_beat.last;
    end
  end

  // The dispatcher queues a read only while this buffer has room for all of
  // its stripes and a job entry, which it holds until we give it back, so a
  // queued job never waits here for room.
  rga_fifo_ram #(
      .DEPTH (PARK_STRIPES),
      .data_t(stripe_beat_t)
  ) park_beats (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(chan_to_park),
      .in_ready(park_in_ready),
      .in_data(chan_integ_beat),
      .out_valid(park_beat_valid),
      .out_ready(park_beat_ready),
      .out_data(park_beat),
      .fifo_count()
  );

  rga_fifo #(
      .DEPTH (PARK_JOBS),
      .data_t(read_job_t)
  ) park_jobs (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(chan_park_new && park_in_ready),
      .in_ready(park_job_in_ready),
      .in_data(chan_integ_job),
      .out_valid(park_job_valid),
      .out_ready(park_beat_valid && park_beat_ready && park_beat.last),
      .out_data(park_job),
      .fifo_count()
  );

  assign park_decoder = LZ4_INDEX_WIDTH'(park_job.decoder);
  assign park_open = park_job_valid && jobs_sub_lzd_open[park_decoder] &&
      (jobs_sub_lzd_ticket[park_decoder] == ticket_t'(park_job.tag));
  assign park_start = park_beat_valid && park_open;

  // Park room back: a parked job as its last stripe leaves, a queued job
  // that its decoder opened before its first stripe came as that stripe
  // enters integrity
  assign park_done = park_beat_valid && park_beat_ready && park_beat.last;
  assign pass_done = (owner == OWNER_CHAN) && src_valid && src_ready && src_beat.first &&
      chan_integ_job.queued;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sub_disp_park_release <= 1'b0;
      sub_disp_park_stripes <= '0;
    end else begin
      sub_disp_park_release <= park_done || pass_done;
      sub_disp_park_stripes <= park_done ? park_job.stripe_count : chan_integ_job.stripe_count;
    end
  end

  // Every stripe of an LZ4 or Deflate job that leaves the scheduler, into
  // integrity or the park buffer, is reported to its pool a cycle later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sub_disp_stripe_valid <= 1'b0;
      sub_disp_stripe <= '0;
    end else begin
      sub_disp_stripe_valid   <= chan_integ_valid && chan_integ_ready && !chan_raw;
      sub_disp_stripe.deflate <= chan_integ_job.decoder_deflate;
    end
  end

  // The integrity input goes to one source for a whole job: a correction
  // resend first, then an opened parked job, then the scheduler. A source
  // whose job or first beat was offered keeps the input until the job's
  // last beat, because an offer is never withdrawn.
  always_comb begin
    owner = owner_q;
    if (owner_q == OWNER_NONE) begin
      if (resend_valid) begin
        owner = OWNER_RESEND;
      end else if (park_start) begin
        owner = OWNER_PARK;
      end else if (chan_offer) begin
        owner = OWNER_CHAN;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_q <= OWNER_NONE;
    end else if (src_valid && src_ready && src_beat.last) begin
      owner_q <= OWNER_NONE;
    end else if (src_valid) begin
      owner_q <= owner;
    end
  end

  // Every scheduler job is a first pass that the error path may correct
  always_comb begin
    src_valid = 1'b0;
    src_beat  = chan_integ_beat;
    src_job   = chan_integ_job;
    src_pass  = '0;
    case (owner)
      OWNER_RESEND: begin
        src_valid = resend_valid;
        src_beat = resend_beat;
        src_job = resend_job;
        src_pass.resend = 1'b1;
        src_pass.correct = resend_hold;
      end
      OWNER_PARK: begin
        src_valid = park_beat_valid;
        src_beat = park_beat;
        src_job = park_job;
        src_pass.correct = 1'b1;
      end
      OWNER_CHAN: begin
        src_valid = chan_offer;
        src_pass.correct = 1'b1;
      end
      default: begin
      end
    endcase
  end

  assign chan_integ_ready = chan_to_park ? park_in_ready : ((owner == OWNER_CHAN) && src_ready);
  assign park_beat_ready = (owner == OWNER_PARK) && src_ready;
  assign resend_ready = (owner == OWNER_RESEND) && src_ready;

  // The job goes to integrity with its first beat, or ahead of it when the
  // beat queue is full
  assign link_job_valid = src_valid && src_beat.first && !job_sent_q;
  assign link_beat_valid = src_valid && (!src_beat.first || job_sent_q || link_job_ready);
  assign src_ready = link_beat_ready && (!src_beat.first || job_sent_q || link_job_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_sent_q <= 1'b0;
    end else if (src_valid && src_ready) begin
      job_sent_q <= 1'b0;
    end else if (link_job_valid && link_job_ready) begin
      job_sent_q <= 1'b1;
    end
  end

  assign sub_jobs_slab_ticket = ticket_t'(src_job.tag);

  rga_integ_rd #(
      .SUB(SUB)
  ) integ_rd (
      .clk(clk),
      .rst_n(rst_n),
      .chan_integ_job_valid(link_job_valid),
      .chan_integ_job_ready(link_job_ready),
      .chan_integ_job(src_job),
      .chan_integ_slab(jobs_sub_slab),
      .chan_integ_pass(src_pass),
      .chan_integ_beat_valid(link_beat_valid),
      .chan_integ_beat_ready(link_beat_ready),
      .chan_integ_beat(src_beat),
      .integ_chan_credit(),
      .integ_dec_beat_valid(integ_beat_valid),
      .integ_dec_beat_ready(integ_beat_ready),
      .integ_dec_beat(integ_beat),
      .integ_dec_beat_route(integ_beat_route),
      .integ_dec_verdict_valid(integ_verdict_valid),
      .integ_dec_verdict(integ_verdict),
      .integ_dec_verdict_route(integ_verdict_route),
      .integ_chan_ecc_valid(integ_ecc_fetch_valid),
      .integ_chan_ecc_ready(ecc_integ_fetch_ready),
      .integ_chan_ecc(integ_ecc_fetch),
      .integ_dispatch_status_valid(integ_status_valid),
      .integ_dispatch_status_ready(integ_status_ready),
      .integ_dispatch_status(integ_status),
      .integ_csr_log_valid(crc_log_valid),
      .integ_csr_log(crc_log),
      .integ_csr_crc_fail_count()
  );

  // Error path: fetch, correction and resend
  rga_top_memory_ecc ecc (
      .clk(clk),
      .rst_n(rst_n),
      .integ_ecc_fetch_valid(integ_ecc_fetch_valid),
      .ecc_integ_fetch_ready(ecc_integ_fetch_ready),
      .integ_ecc_fetch(integ_ecc_fetch),
      .integ_ecc_status_valid(integ_status_valid),
      .ecc_integ_status_ready(integ_status_ready),
      .integ_ecc_status(integ_status),
      .ecc_chan_req_valid(ecc_chan_req_valid),
      .chan_ecc_req_ready(chan_ecc_req_ready),
      .ecc_chan_req(ecc_chan_req),
      .ecc_chan_req_legacy(ecc_chan_req_legacy),
      .csr_ecc_erased(csr_sub_erased),
      .chan_ecc_beat_valid(chan_ecc_beat_valid),
      .ecc_chan_beat_ready(ecc_chan_beat_ready),
      .chan_ecc_beat(chan_ecc_beat),
      .chan_ecc_job(chan_ecc_job),
      .ecc_fix_req_valid(fix_req_valid),
      .fix_ecc_req_ready(fix_req_ready),
      .ecc_fix_req(fix_req),
      .ecc_fix_codeword_valid(fix_codeword_valid),
      .fix_ecc_codeword_ready(fix_codeword_ready),
      .ecc_fix_codeword(fix_codeword),
      .fix_ecc_beat_valid(fix_beat_valid),
      .ecc_fix_beat_ready(fix_beat_ready),
      .fix_ecc_beat(fix_beat),
      .ecc_sub_resend_valid(resend_valid),
      .sub_ecc_resend_ready(resend_ready),
      .ecc_sub_resend_beat(resend_beat),
      .ecc_sub_resend_job(resend_job),
      .ecc_sub_resend_hold(resend_hold),
      .ecc_sub_log_valid(ecc_log_valid),
      .sub_ecc_log_ready(ecc_log_ready),
      .ecc_sub_log(ecc_log),
      .ecc_sub_poison_valid(ecc_top_poison_valid),
      .sub_ecc_poison_ready(top_ecc_poison_ready),
      .ecc_sub_poison(ecc_top_poison),
      .ecc_deflate_failing_valid(ecc_deflate_failing_valid),
      .ecc_deflate_failing_ticket(ecc_deflate_failing_ticket),
      .ecc_deflate_failing_seg(ecc_deflate_failing_seg),
      .ecc_status_fetch(ecc_status_fetch),
      .ecc_top_idle(ecc_top_idle)
  );

  // One error event a cycle to the status, a CRC failure first
  assign ecc_log_ready = !crc_log_valid;
  assign integ_csr_log_valid = crc_log_valid || ecc_log_valid;

  always_comb begin
    integ_csr_log = crc_log_valid ? crc_log : ecc_log;
    integ_csr_log.sub = SUB;
  end

  rga_integ_fix fix (
      .clk(clk),
      .rst_n(rst_n),
      .path_fix_req_valid(fix_req_valid),
      .path_fix_req_ready(fix_req_ready),
      .path_fix_req(fix_req),
      .path_fix_codeword_valid(fix_codeword_valid),
      .path_fix_codeword_ready(fix_codeword_ready),
      .path_fix_codeword(fix_codeword),
      .fix_path_beat_valid(fix_beat_valid),
      .fix_path_beat_ready(fix_beat_ready),
      .fix_path_beat(fix_beat),
      .fix_rsdec_valid(sub_rsdec_valid),
      .rsdec_fix_ready(rsdec_sub_ready),
      .fix_rsdec_request(sub_rsdec_request),
      .rsdec_fix_valid(rsdec_sub_valid),
      .rsdec_fix_result(rsdec_sub_result)
  );

  // Raw jobs stay here
  assign beat_raw = !integ_beat_route.deflate && (integ_beat_route.decoder == RAW_DECODER);
  assign verdict_raw = !integ_verdict_route.deflate && (integ_verdict_route.decoder == RAW_DECODER);

  assign sub_xbar_beat_valid = integ_beat_valid && !beat_raw;
  assign sub_xbar_beat = integ_beat;
  assign sub_xbar_beat_route = integ_beat_route;
  assign integ_beat_ready = beat_raw ? raw_beat_ready : xbar_sub_beat_ready;

  assign sub_xbar_verdict_valid = integ_verdict_valid && !verdict_raw;
  assign sub_xbar_verdict = integ_verdict;
  assign sub_xbar_verdict_route = integ_verdict_route;

  rga_top_memory_raw raw (
      .clk(clk),
      .rst_n(rst_n),
      .integ_raw_beat_valid(integ_beat_valid && beat_raw),
      .raw_integ_beat_ready(raw_beat_ready),
      .integ_raw_beat(integ_beat),
      .integ_raw_beat_route(integ_beat_route),
      .integ_raw_verdict_valid(integ_verdict_valid && verdict_raw),
      .integ_raw_verdict(integ_verdict),
      .integ_raw_verdict_route(integ_verdict_route),
      .raw_jobs_ticket(raw_jobs_ticket),
      .jobs_raw_entry(jobs_raw_entry),
      .raw_jobs_release(raw_jobs_release),
      .raw_jobs_release_ticket(raw_jobs_release_ticket),
      .raw_host_line_valid(raw_host_line_valid),
      .host_raw_line_ready(host_raw_line_ready),
      .raw_host_line(raw_host_line),
      .raw_fill_line_valid(raw_fill_line_valid),
      .fill_raw_line_ready(fill_raw_line_ready),
      .raw_fill_line(raw_fill_line),
      .raw_sub_jobs(raw_jobs),
      .raw_sub_job_start(raw_taken)
  );

  // Write completions by kind; free-list writes need none
  assign mem_comp_write_done_valid = chan_write_done_valid &&
      (chan_write_done.kind == JOB_EVICT_WRITE);
  assign mem_comp_write_done = chan_write_done;
  assign mem_front_meta_done_valid = chan_write_done_valid &&
      (chan_write_done.kind == JOB_MAP_WRITE);
  assign mem_front_meta_done = chan_write_done;

  // Writes and single-stripe reads not yet finished
  assign pending_up = 3'(comp_mem_write_valid && mem_comp_write_ready) +
      3'(front_mem_meta_write_valid && mem_front_meta_write_ready) +
      3'(alloc_chan_write_valid && alloc_chan_write_ready) +
      3'(front_mem_meta_read_valid && mem_front_meta_read_ready) +
      3'(alloc_chan_read_valid && alloc_chan_read_ready);
  assign pending_down = 2'(chan_write_done_valid) +
      2'(mem_front_meta_rsp_valid && front_mem_meta_rsp_ready) +
      2'(chan_alloc_rsp_valid && chan_alloc_rsp_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else if ((pending_up != '0) || (pending_down != '0)) begin
      pending_q <= pending_q + PENDING_WIDTH'(pending_up) - PENDING_WIDTH'(pending_down);
    end
  end

  assign sub_top_idle = (pending_q == '0) && !chan_integ_valid && !park_job_valid &&
      !integ_beat_valid && !integ_ecc_fetch_valid && !integ_status_valid && ecc_top_idle;

endmodule
