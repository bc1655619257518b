// Error path of one subchannel. For a job marked correctable (LZ4, raw or
// Deflate) we fetch the data and check stripes of each failing segment as
// soon as it is known, correct every run of neighbouring failing segments on
// one decoder as its codewords come back, and read a run once more if it
// stays wrong. The job is then resent from its first failing segment, with
// each stripe leaving as soon as its words are final. For an LZ4 job whose
// failing segments form one run, the resend starts on the preview of the
// first device hypothesis, ahead of its rechecks, with failing verdicts held,
// and it is sent again only if the result differs. Failing segments of a
// job not marked correctable get their ECC fetch only.
module rga_top_memory_ecc
  import rga_pkg::*;
  import rga_chan_pkg::*;
  import rga_integ_pkg::*;
  import rga_top_memory_pkg::*;
(
    input  logic                                           clk,
    input  logic                                           rst_n,
    // Failing segments and job ends from read-side integrity
    input  logic                                           integ_ecc_fetch_valid,
    output logic                                           ecc_integ_fetch_ready,
    input  ecc_fetch_t                                     integ_ecc_fetch,
    input  logic                                           integ_ecc_status_valid,
    output logic                                           ecc_integ_status_ready,
    input  rd_status_t                                     integ_ecc_status,
    // Error-path requests to the scheduler
    output logic                                           ecc_chan_req_valid,
    input  logic                                           chan_ecc_req_ready,
    output chan_ecc_req_t                                  ecc_chan_req,
    output logic                                           ecc_chan_req_legacy,
    // Device named failed by software
    input  rga_csr_pkg::erased_device_t                    csr_ecc_erased,
    // Stripes coming back
    input  logic                                           chan_ecc_beat_valid,
    output logic                                           ecc_chan_beat_ready,
    input  stripe_beat_t                                   chan_ecc_beat,
    input  chan_ecc_req_t                                  chan_ecc_job,
    // Segment correction
    output logic                                           ecc_fix_req_valid,
    input  logic                                           fix_ecc_req_ready,
    output fix_req_t                                       ecc_fix_req,
    output logic                                           ecc_fix_codeword_valid,
    input  logic                                           fix_ecc_codeword_ready,
    output logic                        [RS_SYMBOLS*8-1:0] ecc_fix_codeword,
    input  logic                                           fix_ecc_beat_valid,
    output logic                                           ecc_fix_beat_ready,
    input  fix_beat_t                                      fix_ecc_beat,
    // Resent jobs, stripes in order with the job beside each
    output logic                                           ecc_sub_resend_valid,
    input  logic                                           sub_ecc_resend_ready,
    output stripe_beat_t                                   ecc_sub_resend_beat,
    output read_job_t                                      ecc_sub_resend_job,
    output logic                                           ecc_sub_resend_hold,
    // Corrections, uncorrectable segments and retries
    output logic                                           ecc_sub_log_valid,
    input  logic                                           sub_ecc_log_ready,
    output crc_log_t                                       ecc_sub_log,
    // Poison request of a job still failing after its retry
    output logic                                           ecc_sub_poison_valid,
    input  logic                                           sub_ecc_poison_ready,
    output ecc_poison_t                                    ecc_sub_poison,
    // Failing segment of a Deflate job, as its fetch is taken
    output logic                                           ecc_deflate_failing_valid,
    output ticket_t                                        ecc_deflate_failing_ticket,
    output seg_index_t                                     ecc_deflate_failing_seg,
    // Counts and activity
    output logic                                           ecc_status_fetch,
    output logic                                           ecc_top_idle
);


  localparam int unsigned SEGMENTS = ECC_SEGMENTS;
  localparam int unsigned STRIPE_INDEX_WIDTH = ECC_STRIPE_INDEX_WIDTH;
  localparam int unsigned CODEWORD_SHIFT = 6;
  localparam int unsigned STREAM_DEPTH = 4;
  localparam int unsigned STREAM_COUNT_WIDTH = $clog2(STREAM_DEPTH + 1);
  localparam int unsigned REQUEST_COUNT_WIDTH = 4;
  localparam int unsigned SLOT_WIDTH = 4;
  localparam int unsigned SLOT_END = 2 * SEGMENTS + 1;

  typedef ecc_word_t word_t;
  typedef ecc_stripe_index_t stripe_index_t;

  typedef enum logic [3:0] {
    FIX_IDLE,
    FIX_EARLY,
    FIX_LOAD,
    FIX_REQUEST,
    FIX_GATHER,
    FIX_RESULT,
    FIX_RETRY,
    FIX_NEXT,
    FIX_RESEND
  } fix_state_e;

  // Intake
  logic record_valid;
  ecc_record_t record_head;
  logic record_pop;
  logic record_mirror;
  logic build_open_q;
  ecc_record_t build_q;
  logic legacy_valid;
  logic legacy_ready;
  chan_ecc_req_t legacy_head;
  logic intake_idle;

  // Requests and returned stripes
  logic engine_req_valid;
  chan_ecc_req_t engine_req;
  ecc_order_t engine_order;
  logic issue_engine;
  logic request_done;
  logic request_done_gather;
  word_t request_done_word;
  logic request_progress;
  word_t request_progress_word;
  logic fetch_idle;

  // Correction engine
  fix_state_e state_q;
  ecc_record_t rec_q;
  word_t end_word_q;
  codeword_t class_codewords_q;
  stripe_index_t last_stripe_q;
  logic has_rest_q;
  logic [SLOT_WIDTH-1:0] req_index_q;
  logic slot_valid;
  logic slot_skip;
  logic [REQUEST_COUNT_WIDTH-1:0] gap_count;
  logic ready_valid_q;
  word_t ready_word_q;
  logic gather_open;
  logic all_done;
  logic [REQUEST_COUNT_WIDTH-1:0] req_total_q;
  logic [REQUEST_COUNT_WIDTH-1:0] done_q;
  seg_index_t run_first_q;
  seg_index_t run_last_q;
  seg_index_t run_last;
  ecc_seg_t run_head;
  ecc_seg_t run_tail;
  seg_index_t retry_seg;
  logic [SEGMENTS-1:0] retry_mask_q;
  logic [REQUEST_COUNT_WIDTH-1:0] retries_q;
  logic [SEGMENTS-1:0] retried_q;
  logic fix_req_sent_q;
  word_t gather_word_q;
  logic [2:0] gather_slot_q;
  ecc_index_t gather_ecc_q;
  logic gather_issued_all_q;
  logic gather_read;
  logic gather_valid_q;
  logic [RS_SYMBOLS*8-1:0] gather_codeword;
  logic [STREAM_COUNT_WIDTH-1:0] codeword_count;
  logic codeword_in_ready;
  word_t result_word_q;
  logic fix_write;
  logic fix_fire;
  word_t fix_word;
  logic preview_fire;
  logic preview_allowed;
  logic preview_q;
  word_t preview_word_q;
  logic preview_done_q;
  logic preview_final;
  logic preview_read;
  logic resend_out_q;
  rga_csr_pkg::erased_device_t erased_q;
  logic resend_again;
  logic [SEGMENTS-1:0] run_failed;

  // Error events
  logic log_in_ready;
  logic log_busy;
  logic poison_wait;
  logic poison_hold;
  logic events_idle;

  // Resend
  stripe_index_t resend_stripe_q;
  logic resend_issued_all_q;
  logic resend_early_q;
  word_t resend_word;
  logic resend_words_final;
  logic resend_read;
  logic resend_valid_q;
  logic resend_first_q;
  logic resend_last_q;
  stripe_data_t resend_data;
  logic [STREAM_COUNT_WIDTH-1:0] resend_count;
  logic resend_in_ready;
  stripe_beat_t resend_beat_in;
  logic resend_done;

  // Slot 0 holds the separate check-byte request of a job of one or two
  // segments
  function automatic logic [SLOT_WIDTH-1:0] first_slot(input logic [SEG_LOG2_WIDTH-1:0] seg_log2);
    return (seg_log2 < SEG_LOG2_WIDTH'(2)) ? '0 : SLOT_WIDTH'(1);
  endfunction

  // A class of 5k holds 5k codewords and any other class c at most c - 1
  function automatic codeword_t codewords_of(input slab_class_t slab_class);
    return (slab_class_t'(5 * ecc_fifth_of(10'(slab_class))) == slab_class) ?
        codeword_t'(slab_class) : codeword_t'(slab_class - 1'b1);
  endfunction

  rga_top_memory_ecc_intake intake (
      .clk(clk),
      .rst_n(rst_n),
      .integ_ecc_fetch_valid(integ_ecc_fetch_valid),
      .ecc_integ_fetch_ready(ecc_integ_fetch_ready),
      .integ_ecc_fetch(integ_ecc_fetch),
      .integ_ecc_status_valid(integ_ecc_status_valid),
      .ecc_integ_status_ready(ecc_integ_status_ready),
      .integ_ecc_status(integ_ecc_status),
      .intake_engine_record_valid(record_valid),
      .engine_intake_record_ready(record_pop),
      .intake_engine_record(record_head),
      .intake_engine_build_open(build_open_q),
      .intake_engine_build(build_q),
      .intake_issue_legacy_valid(legacy_valid),
      .issue_intake_legacy_ready(legacy_ready),
      .intake_issue_legacy(legacy_head),
      .intake_ecc_idle(intake_idle)
  );

  rga_top_memory_ecc_plan plan (
      .engine_plan_record(rec_q),
      .engine_plan_early(state_q == FIX_EARLY),
      .engine_plan_request(state_q == FIX_REQUEST),
      .engine_plan_retry(state_q == FIX_RETRY),
      .intake_plan_record_valid(record_valid),
      .engine_plan_slot(req_index_q),
      .engine_plan_class_codewords(class_codewords_q),
      .engine_plan_end_word(end_word_q),
      .engine_plan_has_rest(has_rest_q),
      .engine_plan_run_first(run_first_q),
      .engine_plan_run_last(run_last_q),
      .engine_plan_retry_mask(retry_mask_q),
      .plan_engine_slot_valid(slot_valid),
      .plan_fetch_req_valid(engine_req_valid),
      .plan_fetch_req(engine_req),
      .plan_fetch_order(engine_order),
      .plan_engine_gap_count(gap_count),
      .plan_engine_retry_seg(retry_seg),
      .plan_engine_run_last(run_last)
  );

  assign slot_skip = (state_q == FIX_REQUEST) && !slot_valid;

  rga_top_memory_ecc_fetch fetch (
      .clk(clk),
      .rst_n(rst_n),
      .engine_fetch_req_valid(engine_req_valid),
      .engine_fetch_req(engine_req),
      .engine_fetch_order(engine_order),
      .log_fetch_ready(log_in_ready),
      .fetch_engine_issue(issue_engine),
      .intake_issue_legacy_valid(legacy_valid),
      .issue_intake_legacy_ready(legacy_ready),
      .intake_issue_legacy(legacy_head),
      .ecc_chan_req_valid(ecc_chan_req_valid),
      .chan_ecc_req_ready(chan_ecc_req_ready),
      .ecc_chan_req(ecc_chan_req),
      .ecc_chan_req_legacy(ecc_chan_req_legacy),
      .chan_ecc_beat_valid(chan_ecc_beat_valid),
      .ecc_chan_beat_ready(ecc_chan_beat_ready),
      .chan_ecc_beat(chan_ecc_beat),
      .chan_ecc_job(chan_ecc_job),
      .fetch_engine_done(request_done),
      .fetch_engine_done_gather(request_done_gather),
      .fetch_engine_done_word(request_done_word),
      .fetch_engine_progress(request_progress),
      .fetch_engine_progress_word(request_progress_word),
      .engine_fetch_fix_write(fix_write),
      .engine_fetch_fix_word(fix_word),
      .engine_fetch_fix_data(fix_ecc_beat.data),
      .engine_fetch_gather_read(gather_read),
      .engine_fetch_gather_word(gather_word_q),
      .engine_fetch_gather_ecc_index(gather_ecc_q),
      .engine_fetch_gather_ecc_slot(gather_slot_q),
      .fetch_engine_gather_codeword(gather_codeword),
      .engine_fetch_resend_read(resend_read),
      .engine_fetch_resend_stripe(resend_stripe_q),
      .fetch_engine_resend_data(resend_data),
      .ecc_status_fetch(ecc_status_fetch),
      .fetch_ecc_idle(fetch_idle)
  );

  // Correction engine, one job at a time and one run of consecutive
  // failing segments at a time
  assign run_head = rec_q.segs[run_first_q];
  assign run_tail = rec_q.segs[run_last_q];


  // A first pass gathers a codeword once the request that fetched its check
  // bytes is back, and these come back in codeword order. A retry is sent
  // after every first request, so once there is one all must be back.
  assign all_done = (done_q == req_total_q + retries_q);
  assign gather_open = (retries_q != '0) ? all_done :
      (ready_valid_q && (gather_word_q <= ready_word_q));
  assign record_pop = ((state_q == FIX_IDLE) || (state_q == FIX_EARLY)) && record_valid;
  // An idle engine takes a job's failing segments as they come, before the
  // job's status closes its record, and fetches each segment's stripes
  // straight away
  assign record_mirror = build_open_q && !record_valid &&
      ((state_q == FIX_IDLE) || (state_q == FIX_EARLY));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q             <= FIX_IDLE;
      req_index_q         <= '0;
      req_total_q         <= '0;
      retries_q           <= '0;
      retried_q           <= '0;
      done_q              <= '0;
      ready_valid_q       <= 1'b0;
      ready_word_q        <= '0;
      run_first_q         <= '0;
      run_last_q          <= '0;
      retry_mask_q        <= '0;
      has_rest_q          <= 1'b0;
      end_word_q          <= '0;
      class_codewords_q   <= '0;
      last_stripe_q       <= '0;
      fix_req_sent_q      <= 1'b0;
      gather_word_q       <= '0;
      gather_slot_q       <= '0;
      gather_ecc_q        <= '0;
      gather_issued_all_q <= 1'b0;
      result_word_q       <= '0;
      resend_stripe_q     <= '0;
      resend_issued_all_q <= 1'b0;
      resend_early_q      <= 1'b0;
      preview_q           <= 1'b0;
      preview_word_q      <= '0;
      preview_done_q      <= 1'b0;
      resend_out_q        <= 1'b0;
    end else begin
      if (preview_fire) begin
        preview_word_q <= preview_word_q + 1'b1;
        if (fix_ecc_beat.last) begin
          preview_done_q <= 1'b1;
        end
      end
      if (resend_done) begin
        resend_out_q <= 1'b1;
      end
      if (resend_read) begin
        resend_stripe_q <= resend_stripe_q + 1'b1;
        if (resend_stripe_q == last_stripe_q) begin
          resend_issued_all_q <= 1'b1;
        end
      end
      if (fix_fire && (run_last_q == rec_q.last_seg) &&
          ((run_failed == '0) || retried_q[run_first_q])) begin
        resend_early_q <= 1'b1;
      end
      if (request_done && (state_q != FIX_IDLE)) begin
        done_q <= done_q + 1'b1;
      end
      if (request_done && request_done_gather) begin
        ready_valid_q <= 1'b1;
        ready_word_q  <= request_done_word;
      end else if (request_progress && (!ready_valid_q || (request_progress_word > ready_word_q))) begin
        ready_valid_q <= 1'b1;
        ready_word_q  <= request_progress_word;
      end
      unique case (state_q)
        FIX_IDLE: begin
          done_q        <= '0;
          ready_valid_q <= 1'b0;
          retries_q     <= '0;
          if (record_valid) begin
            req_index_q <= first_slot(record_head.job.seg_log2);
            state_q <= FIX_LOAD;
          end else if (build_open_q) begin
            req_index_q       <= first_slot(build_q.job.seg_log2);
            class_codewords_q <= codewords_of(build_q.slab.slab_class);
            state_q           <= FIX_EARLY;
          end
        end
        FIX_EARLY: begin
          if (issue_engine) begin
            req_index_q <= req_index_q + 1'b1;
          end
          if (record_valid) begin
            state_q <= FIX_LOAD;
          end
        end
        FIX_LOAD: begin
          class_codewords_q <= codewords_of(rec_q.slab.slab_class);
          end_word_q <= word_t'((rec_q.end_offset - 1'b1) >> CODEWORD_SHIFT);
          last_stripe_q <= stripe_index_t'(ecc_fifth_of(10'((rec_q.end_offset - 1'b1) >> 4)));
          has_rest_q    <= (rec_q.segs[rec_q.last_seg].last !=
                            word_t'((rec_q.end_offset - 1'b1) >> CODEWORD_SHIFT));
          req_total_q   <= REQUEST_COUNT_WIDTH'(rec_q.last_seg) + 1'b1 + gap_count +
              REQUEST_COUNT_WIDTH'(rec_q.job.seg_log2 < SEG_LOG2_WIDTH'(2)) +
              REQUEST_COUNT_WIDTH'(rec_q.segs[rec_q.last_seg].last !=
                                   word_t'((rec_q.end_offset - 1'b1) >> CODEWORD_SHIFT));
          resend_stripe_q <= rec_q.segs[0].stripe;
          resend_issued_all_q <= 1'b0;
          resend_early_q <= 1'b0;
          resend_out_q <= 1'b0;
          preview_q <= 1'b0;
          retried_q <= '0;
          run_first_q <= '0;
          state_q <= FIX_REQUEST;
        end
        FIX_REQUEST: begin
          if (issue_engine || slot_skip) begin
            req_index_q <= req_index_q + 1'b1;
            if (req_index_q == SLOT_WIDTH'(SLOT_END - 1)) begin
              fix_req_sent_q <= 1'b0;
              run_last_q     <= run_last;
              state_q        <= FIX_GATHER;
            end
          end
        end
        FIX_GATHER: begin
          if (ecc_fix_req_valid && fix_ecc_req_ready) begin
            fix_req_sent_q <= 1'b1;
            preview_q <= ecc_fix_req.preview;
            preview_word_q <= run_head.first;
            preview_done_q <= 1'b0;
            gather_word_q <= run_head.first;
            gather_slot_q <= 3'(run_head.first - word_t'(5 * ecc_fifth_of(10'(run_head.first))));
            gather_ecc_q <= ecc_index_t'(ecc_fifth_of(10'(run_head.first)));
            gather_issued_all_q <= 1'b0;
          end
          if (gather_read) begin
            gather_word_q <= gather_word_q + 1'b1;
            gather_slot_q <= (gather_slot_q == 3'd4) ? '0 : gather_slot_q + 1'b1;
            gather_ecc_q  <= gather_ecc_q + ecc_index_t'(gather_slot_q == 3'd4);
            if (gather_word_q == run_tail.last) begin
              gather_issued_all_q <= 1'b1;
              result_word_q       <= run_head.first;
              state_q             <= FIX_RESULT;
            end
          end
        end
        FIX_RESULT: begin
          if (fix_fire) begin
            result_word_q <= result_word_q + 1'b1;
            if (fix_ecc_beat.last) begin
              fix_req_sent_q <= 1'b0;
              if (resend_again) begin
                preview_q           <= 1'b0;
                resend_stripe_q     <= rec_q.segs[0].stripe;
                resend_issued_all_q <= 1'b0;
                resend_early_q      <= 1'b0;
                resend_out_q        <= 1'b0;
              end
              if ((run_failed != '0) && !retried_q[run_first_q]) begin
                retried_q[run_first_q] <= 1'b1;
                retry_mask_q <= run_failed;
                state_q <= FIX_RETRY;
              end else if (preview_q && fix_ecc_beat.kept) begin
                preview_q <= 1'b0;
                state_q   <= FIX_IDLE;
              end else if (run_last_q == rec_q.last_seg) begin
                state_q <= FIX_RESEND;
              end else begin
                run_first_q <= run_last_q + 1'b1;
                state_q     <= FIX_NEXT;
              end
            end
          end
        end
        FIX_NEXT: begin
          run_last_q <= run_last;
          state_q    <= FIX_GATHER;
        end
        FIX_RETRY: begin
          if (issue_engine) begin
            retries_q <= retries_q + 1'b1;
            retry_mask_q[retry_seg] <= 1'b0;
            if (retry_mask_q == (SEGMENTS'(1) << retry_seg)) begin
              state_q <= FIX_GATHER;
            end
          end
        end
        FIX_RESEND: begin
          if (resend_done) begin
            state_q <= FIX_IDLE;
          end
        end
        default: state_q <= FIX_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (record_pop) begin
      rec_q <= record_head;
    end else if (record_mirror) begin
      rec_q <= build_q;
    end
  end

  // Correction request, then the segment's codewords through a small queue
  assign ecc_fix_req_valid = (state_q == FIX_GATHER) && !fix_req_sent_q &&
      ((retries_q == '0) || all_done);
  assign ecc_fix_req.codewords = fix_index_t'(run_tail.last - run_head.first + 1'b1);
  assign ecc_fix_req.seg_lane = run_head.lane;
  assign ecc_fix_req.last_unit = fix_unit_t'(run_last_q - run_first_q);
  assign ecc_fix_req.group = RS_GROUP_WIDTH'(run_head.first - word_t'(5 * ecc_fifth_of(
      10'(run_head.first)
  )));

  always_comb begin
    ecc_fix_req.unit_bytes = '0;
    for (int unit = 0; unit < SEGMENTS; unit++) begin
      if (seg_index_t'(unit) <= seg_index_t'(run_last_q - run_first_q)) begin
        ecc_fix_req.unit_bytes[unit] = rec_q.segs[run_first_q+seg_index_t'(unit)].bytes;
      end
    end
  end

  // The named device is taken once per record, so a register write cannot
  // change a request that is waiting
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      erased_q <= '0;
    end else if (state_q == FIX_LOAD) begin
      erased_q <= csr_ecc_erased;
    end
  end

  assign ecc_fix_req.erase_valid = erased_q.valid;
  assign ecc_fix_req.erase_device = erased_q.device;

  // Preview for a first correction of an LZ4 job whose failing segments
  // form one run. The raw builder and the Deflate lanes take one resend.
  assign preview_allowed = !rec_q.job.decoder_deflate && (rec_q.job.decoder != RAW_DECODER) &&
      (run_first_q == '0) && (run_last_q == rec_q.last_seg) && (retries_q == '0);
  assign ecc_fix_req.preview = preview_allowed;

  // A preview resend read takes the buffer's read port ahead of the gather.
  // The decoder restarts on the resend's first stripe and decodes the chunk
  // again from there, so a late request whose codewords come back just then
  // must not push that stripe back.
  assign gather_read = (state_q == FIX_GATHER) && fix_req_sent_q && !gather_issued_all_q &&
      gather_open && ((32'(codeword_count) + 32'(gather_valid_q)) < STREAM_DEPTH) &&
      !(preview_q && resend_read);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gather_valid_q <= 1'b0;
    end else begin
      gather_valid_q <= gather_read;
    end
  end

  rga_fifo #(
      .DEPTH (STREAM_DEPTH),
      .data_t(logic [RS_SYMBOLS*8-1:0])
  ) codewords (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(gather_valid_q),
      .in_ready(codeword_in_ready),
      .in_data(gather_codeword),
      .out_valid(ecc_fix_codeword_valid),
      .out_ready(fix_ecc_codeword_ready),
      .out_data(ecc_fix_codeword),
      .fifo_count(codeword_count)
  );

  // Corrected words go back into the buffer. Lanes of segments that were
  // not corrected, and of other segments, carry the bytes as read.
  // Preview beats are written as they come. Result beats wait until the
  // preview's resend has left, because they may overwrite its words.
  assign ecc_fix_beat_ready = fix_ecc_beat.preview ?
      ((state_q == FIX_GATHER) || (state_q == FIX_RESULT)) :
      ((state_q == FIX_RESULT) && !log_busy && !poison_wait && (!preview_q || resend_out_q));
  assign preview_fire = fix_ecc_beat_valid && ecc_fix_beat_ready && fix_ecc_beat.preview;
  assign fix_fire = fix_ecc_beat_valid && ecc_fix_beat_ready && !fix_ecc_beat.preview;
  assign fix_write = (fix_fire && fix_ecc_beat.corrected) || preview_fire;
  assign fix_word = preview_fire ? preview_word_q : result_word_q;
  assign resend_again = preview_q && !fix_ecc_beat.kept;

  always_comb begin
    run_failed = '0;
    for (int index = 0; index < SEGMENTS; index++) begin
      if ((seg_index_t'(index) >= run_first_q) && (seg_index_t'(index) <= run_last_q) &&
          !fix_ecc_beat.unit_ok[seg_index_t'(index)-run_first_q]) begin
        run_failed[index] = 1'b1;
      end
    end
  end

  rga_top_memory_ecc_events events (
      .clk(clk),
      .rst_n(rst_n),
      .engine_events_record(rec_q),
      .engine_events_record_load(record_pop),
      .engine_events_run_first(run_first_q),
      .engine_events_run_last(run_last_q),
      .engine_events_run_retried(retried_q[run_first_q]),
      .engine_events_run_failed(run_failed),
      .engine_events_fix_fire(fix_fire),
      .engine_events_fix_beat(fix_ecc_beat),
      .events_engine_log_busy(log_busy),
      .events_fetch_log_ready(log_in_ready),
      .events_engine_poison_wait(poison_wait),
      .events_engine_poison_hold(poison_hold),
      .ecc_sub_log_valid(ecc_sub_log_valid),
      .sub_ecc_log_ready(sub_ecc_log_ready),
      .ecc_sub_log(ecc_sub_log),
      .ecc_sub_poison_valid(ecc_sub_poison_valid),
      .sub_ecc_poison_ready(sub_ecc_poison_ready),
      .ecc_sub_poison(ecc_sub_poison),
      .events_ecc_idle(events_idle)
  );

  // Resend from the first failing segment's stripe to the job's last. Once
  // the last run is known to need no retry, a stripe goes as soon as both
  // of its words are final, so the resend trails the corrected words.
  assign resend_word = word_t'(resend_stripe_q) + word_t'(resend_stripe_q[STRIPE_INDEX_WIDTH-1:2]);
  assign resend_words_final = ((resend_word + 1'b1) < result_word_q) ||
      (resend_word > run_tail.last);
  assign resend_read = (preview_q ? preview_read :
                        (((state_q == FIX_RESEND) ||
                          ((state_q == FIX_RESULT) && resend_early_q && resend_words_final)) &&
                         all_done && !poison_hold)) &&
      !resend_issued_all_q && ((32'(resend_count) + 32'(resend_valid_q)) < STREAM_DEPTH);

  // The preview's resend trails its words, and the words after the run
  // once every request is back
  assign preview_final = ((resend_word + 1'b1) < preview_word_q) || (preview_done_q && all_done);
  assign preview_read = ((state_q == FIX_GATHER) || (state_q == FIX_RESULT)) && preview_final;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resend_valid_q <= 1'b0;
      resend_first_q <= 1'b0;
      resend_last_q  <= 1'b0;
    end else begin
      resend_valid_q <= resend_read;
      if (resend_read) begin
        resend_first_q <= (resend_stripe_q == rec_q.segs[0].stripe);
        resend_last_q  <= (resend_stripe_q == last_stripe_q);
      end
    end
  end

  assign resend_beat_in.data  = resend_data;
  assign resend_beat_in.first = resend_first_q;
  assign resend_beat_in.last  = resend_last_q;

  rga_fifo #(
      .DEPTH (STREAM_DEPTH),
      .data_t(stripe_beat_t)
  ) resend (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(resend_valid_q),
      .in_ready(resend_in_ready),
      .in_data(resend_beat_in),
      .out_valid(ecc_sub_resend_valid),
      .out_ready(sub_ecc_resend_ready),
      .out_data(ecc_sub_resend_beat),
      .fifo_count(resend_count)
  );

  assign resend_done = ecc_sub_resend_valid && sub_ecc_resend_ready && ecc_sub_resend_beat.last;

  // A preview's failing verdicts are held, not final
  assign ecc_sub_resend_hold = preview_q;

  // The resent job starts at the first failing segment's first stored byte
  always_comb begin
    ecc_sub_resend_job = rec_q.job;
    ecc_sub_resend_job.first_stripe = rec_q.slab.start_stripe +
        stripe_addr_t'(rec_q.segs[0].stripe);
    ecc_sub_resend_job.stripe_count = SLAB_CLASS_WIDTH'(last_stripe_q - rec_q.segs[0].stripe + 1'b1);
    ecc_sub_resend_job.first_offset = 7'(rec_q.segs[0].stripe_lane);
    ecc_sub_resend_job.skip_bytes = '0;
    ecc_sub_resend_job.seg_first = chunk_len_t'(rec_q.segs[0].seg);
  end

  assign ecc_top_idle = intake_idle && events_idle && fetch_idle && (state_q == FIX_IDLE);

  // A Deflate lane hears of a failing segment as its fetch is taken. Its
  // verdict reaches the lane only behind the segment's beats, which the lane
  // takes at its decode rate, and the lane uses the early word to stop at
  // the segment's boundary.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_deflate_failing_valid <= 1'b0;
      ecc_deflate_failing_ticket <= '0;
      ecc_deflate_failing_seg <= '0;
    end else begin
      ecc_deflate_failing_valid <= integ_ecc_fetch_valid && ecc_integ_fetch_ready &&
          integ_ecc_fetch.correct && integ_ecc_fetch.job.decoder_deflate;
      ecc_deflate_failing_ticket <= ticket_t'(integ_ecc_fetch.tag);
      ecc_deflate_failing_seg <= integ_ecc_fetch.seg;
    end
  end

endmodule
