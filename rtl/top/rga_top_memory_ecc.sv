// Error path of one subchannel. For an LZ4 job we fetch the data and check
// stripes of each failing segment as soon as it is known, correct every run
// of neighbouring failing segments on one decoder as its codewords come
// back, and read a run once more if it stays wrong. The job is then resent
// from its first failing segment, with each stripe leaving as soon as its
// words are final. Failing segments of other jobs get their ECC fetch only.
module rga_top_memory_ecc
  import rga_pkg::*;
  import rga_chan_pkg::*;
  import rga_integ_pkg::*;
  import rga_top_memory_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    // Failing segments and job ends from read-side integrity
    input  logic                             integ_ecc_fetch_valid,
    output logic                             ecc_integ_fetch_ready,
    input  ecc_fetch_t                       integ_ecc_fetch,
    input  logic                             integ_ecc_status_valid,
    output logic                             ecc_integ_status_ready,
    input  rd_status_t                       integ_ecc_status,
    // Error-path requests to the scheduler
    output logic                             ecc_chan_req_valid,
    input  logic                             chan_ecc_req_ready,
    output chan_ecc_req_t                    ecc_chan_req,
    // Stripes coming back
    input  logic                             chan_ecc_beat_valid,
    output logic                             ecc_chan_beat_ready,
    input  stripe_beat_t                     chan_ecc_beat,
    input  chan_ecc_req_t                    chan_ecc_job,
    // Segment correction
    output logic                             ecc_fix_req_valid,
    input  logic                             fix_ecc_req_ready,
    output fix_req_t                         ecc_fix_req,
    output logic                             ecc_fix_codeword_valid,
    input  logic                             fix_ecc_codeword_ready,
    output logic          [RS_SYMBOLS*8-1:0] ecc_fix_codeword,
    input  logic                             fix_ecc_beat_valid,
    output logic                             ecc_fix_beat_ready,
    input  fix_beat_t                        fix_ecc_beat,
    // Resent jobs, stripes in order with the job beside each
    output logic                             ecc_sub_resend_valid,
    input  logic                             sub_ecc_resend_ready,
    output stripe_beat_t                     ecc_sub_resend_beat,
    output read_job_t                        ecc_sub_resend_job,
    // Corrections, uncorrectable segments and retries
    output logic                             ecc_sub_log_valid,
    input  logic                             sub_ecc_log_ready,
    output crc_log_t                         ecc_sub_log,
    // Poison request of a job still failing after its retry
    output logic                             ecc_sub_poison_valid,
    input  logic                             sub_ecc_poison_ready,
    output ecc_poison_t                      ecc_sub_poison,
    // Counts and activity
    output logic                             ecc_status_fetch,
    output logic                             ecc_top_idle
);

  localparam int unsigned SEGMENTS = ECC_SEGMENTS;
  localparam int unsigned WORD_WIDTH = 7;
  localparam int unsigned ECC_INDEX_WIDTH = 4;
  localparam int unsigned STRIPE_INDEX_WIDTH = 7;
  localparam int unsigned CODEWORD_SHIFT = 6;
  localparam int unsigned RECIPROCAL_5 = 205;
  localparam int unsigned RECIPROCAL_SHIFT = 10;
  localparam int unsigned RECORD_DEPTH = ECC_RECORD_DEPTH;
  localparam int unsigned LEGACY_DEPTH = ECC_LEGACY_DEPTH;
  localparam int unsigned ORDER_DEPTH = 8;
  localparam int unsigned STREAM_DEPTH = 4;
  localparam int unsigned STREAM_COUNT_WIDTH = $clog2(STREAM_DEPTH + 1);
  localparam int unsigned REQUEST_COUNT_WIDTH = 4;
  localparam int unsigned SLOT_WIDTH = 4;
  localparam int unsigned SLOT_GAP = SEGMENTS;
  localparam int unsigned SLOT_REST = 2 * SEGMENTS - 1;
  localparam int unsigned SLOT_END = 2 * SEGMENTS;

  typedef logic [EXPANDED_LEN_WIDTH-1:0] expanded_t;
  typedef logic [WORD_WIDTH-1:0] word_t;
  typedef logic [STRIPE_INDEX_WIDTH-1:0] stripe_index_t;
  typedef logic [ECC_INDEX_WIDTH-1:0] ecc_index_t;

  // One failing segment: its codewords and where its stored bytes start
  typedef struct packed {
    seg_index_t seg;
    word_t first;
    word_t last;
    logic [CODEWORD_LANE_WIDTH-1:0] lane;
    chunk_len_t bytes;
    stripe_index_t stripe;
    stripe_lane_t stripe_lane;
  } fix_seg_t;

  // One job to correct and resend
  typedef struct packed {
    read_job_t job;
    rd_slab_t slab;
    seg_index_t last_seg;
    fix_seg_t [SEGMENTS-1:0] segs;
    expanded_t end_offset;
  } fix_record_t;

  // A request sent to the scheduler, for sorting its stripes
  typedef struct packed {
    logic legacy;
    logic data;
    stripe_index_t data_first;
    stripe_index_t data_count;
    ecc_index_t ecc_first;
    word_t word_first;
    word_t word_last;
    logic gather;
  } order_t;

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
  logic collect_open_q;
  read_tag_t collect_tag_q;
  logic fetch_match;
  logic take_fetch;
  logic take_status;
  logic item_valid_q;
  logic item_status_q;
  ecc_fetch_t item_fetch_q;
  rd_status_t item_status_data_q;
  expanded_t item_offset_q;
  slab_class_t item_fifths_q;
  logic item_ready;
  logic item_fire;
  word_t item_first;
  word_t item_last;
  chan_ecc_req_t legacy_req;
  fix_seg_t item_seg;
  logic build_open_q;
  fix_record_t build_q;
  fix_record_t record_in;
  logic record_push;
  logic record_in_ready;
  logic legacy_push;
  logic legacy_in_ready;

  // Request issue
  logic record_valid;
  fix_record_t record_head;
  logic record_pop;
  logic record_mirror;
  logic legacy_valid;
  chan_ecc_req_t legacy_head;
  logic legacy_pop;
  logic engine_req_valid;
  chan_ecc_req_t engine_req;
  order_t engine_order;
  order_t legacy_order;
  logic order_in_ready;
  logic issue_engine;
  logic issue_legacy;
  logic req_fire;

  // Stripes coming back
  logic sink_valid;
  ecc_sink_entry_t sink_in;
  ecc_sink_entry_t sink_head;
  logic sink_pop;
  logic order_valid;
  order_t order_head;
  logic order_pop;
  stripe_index_t beat_count_q;
  logic beat_data;
  logic [3:0] open_q;
  logic request_done;

  // Correction engine
  fix_state_e state_q;
  fix_record_t rec_q;
  word_t end_word_q;
  codeword_t class_codewords_q;
  stripe_index_t last_stripe_q;
  logic has_rest_q;
  logic [SLOT_WIDTH-1:0] req_index_q;
  logic slot_valid;
  logic slot_skip;
  logic [SEGMENTS-1:0] gap_before;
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
  fix_seg_t run_head;
  fix_seg_t run_tail;
  seg_index_t retry_seg;
  fix_seg_t retry_now;
  logic [SEGMENTS-1:0] retry_mask_q;
  logic [REQUEST_COUNT_WIDTH-1:0] retries_q;
  logic [SEGMENTS-1:0] retried_q;
  logic retry_skip_first;
  logic fix_req_sent_q;
  word_t gather_word_q;
  logic [2:0] gather_slot_q;
  ecc_index_t gather_ecc_q;
  logic gather_issued_all_q;
  logic gather_read;
  logic gather_valid_q;
  logic [RS_SYMBOLS*8-1:0] gather_codeword;
  logic [STREAM_COUNT_WIDTH-1:0] codeword_count;
  word_t result_word_q;
  logic fix_write;
  logic fix_fire;
  logic [SEGMENTS-1:0] run_failed;

  // Error events
  logic log_push;
  crc_log_t log_entry;
  logic log_in_ready;
  logic log_busy_q;
  seg_index_t log_index_q;
  seg_index_t log_last_q;
  logic [SEGMENTS-1:0] log_ok_q;
  logic log_final_q;
  logic log_first_ok_q;
  logic [DEVICE_WIDTH-1:0] log_device_q;
  fix_index_t log_codewords_q;

  // Poison request
  logic poison_sent_q;
  logic poison_raise;
  logic poison_wait;
  logic poison_hold;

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
  stripe_beat_t resend_beat_in;
  logic resend_done;

  function automatic slab_class_t fifth_of(input logic [9:0] value);
    logic [17:0] product;
    product = 18'(value) * 18'(RECIPROCAL_5);
    return slab_class_t'(product >> RECIPROCAL_SHIFT);
  endfunction

  // A class of 5k holds 5k codewords and any other class c at most c - 1
  function automatic codeword_t codewords_of(input slab_class_t slab_class);
    return (slab_class_t'(5 * fifth_of(10'(slab_class))) == slab_class) ? codeword_t'(slab_class) :
        codeword_t'(slab_class - 1'b1);
  endfunction

  function automatic expanded_t offset_of(input stripe_index_t stripe, input stripe_index_t start,
                                          input expanded_t lane);
    stripe_index_t delta;
    delta = stripe - start;
    return (expanded_t'(delta) << 6) + (expanded_t'(delta) << 4) + lane;
  endfunction

  // Intake. A job's failing segments are pushed before its status, or with
  // it for the last segment, and a later job's only after it. A failing
  // segment therefore goes ahead of the status queue only when it belongs
  // to the job being collected or to the job at the head of the status
  // queue. Tickets are unique among jobs in flight, and a clean status
  // never closes a record.
  assign fetch_match = integ_ecc_fetch_valid && integ_ecc_fetch.correct &&
      ((collect_open_q && (integ_ecc_fetch.tag == collect_tag_q)) ||
       (integ_ecc_status_valid && (integ_ecc_fetch.tag == integ_ecc_status.tag)));
  assign take_fetch = item_ready && integ_ecc_fetch_valid && (fetch_match || !integ_ecc_status_valid);
  assign take_status = item_ready && integ_ecc_status_valid && !fetch_match;
  assign ecc_integ_fetch_ready = take_fetch;
  assign ecc_integ_status_ready = take_status;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      collect_open_q <= 1'b0;
      collect_tag_q  <= '0;
    end else if (take_fetch && integ_ecc_fetch.correct) begin
      collect_open_q <= 1'b1;
      collect_tag_q  <= integ_ecc_fetch.tag;
    end else if (take_status && integ_ecc_status.error && integ_ecc_status.pass.correct &&
                 (integ_ecc_status.tag == collect_tag_q)) begin
      collect_open_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_valid_q <= 1'b0;
    end else if (item_ready) begin
      item_valid_q <= take_fetch || take_status;
    end
  end

  always_ff @(posedge clk) begin
    if (take_fetch || take_status) begin
      item_status_q <= take_status;
      item_fetch_q <= integ_ecc_fetch;
      item_status_data_q <= integ_ecc_status;
      item_offset_q <= offset_of(
          stripe_index_t'(integ_ecc_fetch.seg_stripe),
          stripe_index_t'(integ_ecc_fetch.slab.start_stripe),
          expanded_t'(integ_ecc_fetch.seg_lane)
      );
      item_fifths_q <= fifth_of(10'(integ_ecc_fetch.slab.slab_class));
    end
  end

  // Codeword range of a failing segment
  assign item_first = word_t'(item_offset_q >> CODEWORD_SHIFT);
  assign item_last = word_t'((item_offset_q + expanded_t'(item_fetch_q.seg_bytes) - 1'b1) >>
                             CODEWORD_SHIFT);
  assign item_seg.seg = item_fetch_q.seg;
  assign item_seg.first = item_first;
  assign item_seg.last = item_last;
  assign item_seg.lane = item_offset_q[CODEWORD_LANE_WIDTH-1:0];
  assign item_seg.bytes = item_fetch_q.seg_bytes;
  assign item_seg.stripe = stripe_index_t'(item_fetch_q.seg_stripe) -
      stripe_index_t'(item_fetch_q.slab.start_stripe);
  assign item_seg.stripe_lane = item_fetch_q.seg_lane;

  // ECC fetch of a job that is not corrected. A class of 5k holds 5k
  // codewords and any other class c at most c - 1, and both give the
  // scheduler the right data stripe count, which is all it takes the
  // codeword count for.
  always_comb begin
    slab_class_t class_whole;
    class_whole = (item_fifths_q << 2) + item_fifths_q;
    legacy_req.kind = JOB_ECC_FETCH;
    legacy_req.tag = item_fetch_q.tag;
    legacy_req.start_stripe = item_fetch_q.slab.start_stripe;
    legacy_req.codewords = (class_whole == item_fetch_q.slab.slab_class) ?
        codeword_t'(item_fetch_q.slab.slab_class) :
        codeword_t'(item_fetch_q.slab.slab_class - 1'b1);
    legacy_req.codeword_first = codeword_t'(item_first);
    legacy_req.codeword_last = codeword_t'(item_last);
    legacy_req.fetch_data = 1'b0;
    legacy_req.fetch_ecc = 1'b1;
  end

  // Records: a job's failing segments, closed by its status
  assign legacy_push = item_valid_q && !item_status_q && !item_fetch_q.correct;
  assign record_push = item_valid_q && item_status_q && build_open_q &&
      item_status_data_q.error && item_status_data_q.pass.correct &&
      (item_status_data_q.tag == build_q.job.tag);
  assign item_ready = !item_valid_q || (legacy_push ? legacy_in_ready :
                                        (record_push ? record_in_ready : 1'b1));
  assign item_fire = item_valid_q && item_ready;

  always_comb begin
    record_in = build_q;
    record_in.end_offset = offset_of(
      stripe_index_t'(item_status_data_q.end_stripe),
      stripe_index_t'(build_q.slab.start_stripe),
      expanded_t'(item_status_data_q.end_lane)
    ) + expanded_t'(item_status_data_q.end_bytes);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      build_open_q <= 1'b0;
    end else if (item_fire) begin
      if (record_push) begin
        build_open_q <= 1'b0;
      end else if (!item_status_q && item_fetch_q.correct) begin
        build_open_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (item_fire && !item_status_q && item_fetch_q.correct) begin
      if (!build_open_q) begin
        build_q.job        <= item_fetch_q.job;
        build_q.slab       <= item_fetch_q.slab;
        build_q.last_seg   <= '0;
        build_q.segs[0]    <= item_seg;
        build_q.end_offset <= '0;
      end else begin
        build_q.last_seg <= build_q.last_seg + 1'b1;
        build_q.segs[build_q.last_seg+1'b1] <= item_seg;
      end
    end
  end

  rga_fifo #(
      .DEPTH (RECORD_DEPTH),
      .data_t(fix_record_t)
  ) records (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(record_push),
      .in_ready(record_in_ready),
      .in_data(record_in),
      .out_valid(record_valid),
      .out_ready(record_pop),
      .out_data(record_head),
      .fifo_count()
  );

  rga_fifo #(
      .DEPTH (LEGACY_DEPTH),
      .data_t(chan_ecc_req_t)
  ) legacy (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(legacy_push),
      .in_ready(legacy_in_ready),
      .in_data(legacy_req),
      .out_valid(legacy_valid),
      .out_ready(legacy_pop),
      .out_data(legacy_head),
      .fifo_count()
  );

  // Requests of the record in the engine, in slots: data and ECC of each
  // failing segment in order, then the data between failing segments that
  // are not neighbours, then the data after the last one up to the job's
  // end. A segment that shares its first codeword with the one before
  // leaves that word as the earlier request wrote it.
  always_comb begin
    for (int index = 0; index < SEGMENTS; index++) begin
      gap_before[index] = (index != 0) && (seg_index_t'(index) <= rec_q.last_seg) &&
          (rec_q.segs[index].first > rec_q.segs[index-1].last + 1'b1);
    end
  end

  always_comb begin
    gap_count = '0;
    for (int index = 0; index < SEGMENTS; index++) begin
      gap_count = gap_count + REQUEST_COUNT_WIDTH'(gap_before[index]);
    end
  end

  always_comb begin
    seg_index_t index;
    slot_valid = 1'b0;
    index = seg_index_t'(req_index_q);
    if (req_index_q < SLOT_WIDTH'(SLOT_GAP)) begin
      slot_valid = (index <= rec_q.last_seg);
    end else if (req_index_q < SLOT_WIDTH'(SLOT_REST)) begin
      slot_valid = gap_before[seg_index_t'(req_index_q-SLOT_WIDTH'(SLOT_GAP-1))];
    end else if (req_index_q == SLOT_WIDTH'(SLOT_REST)) begin
      slot_valid = has_rest_q;
    end
  end

  assign slot_skip = (state_q == FIX_REQUEST) && !slot_valid;

  always_comb begin
    fix_seg_t seg;
    fix_seg_t seg_before;
    seg_index_t index;
    logic skip_first;
    index = seg_index_t'(req_index_q);
    seg = rec_q.segs[index];
    seg_before = rec_q.segs[index-1'b1];
    engine_req = '0;
    engine_req.kind = JOB_ECC_FETCH;
    engine_req.tag = rec_q.job.tag;
    engine_req.start_stripe = rec_q.slab.start_stripe;
    engine_req.codewords = class_codewords_q;
    engine_order = '0;
    if (req_index_q < SLOT_WIDTH'(SLOT_GAP)) begin
      engine_req.codeword_first = codeword_t'(seg.first);
      engine_req.codeword_last = codeword_t'(seg.last);
      engine_req.fetch_data = 1'b1;
      engine_req.fetch_ecc = 1'b1;
      engine_order.gather = 1'b1;
    end else if (req_index_q < SLOT_WIDTH'(SLOT_REST)) begin
      seg = rec_q.segs[seg_index_t'(req_index_q-SLOT_WIDTH'(SLOT_GAP-1))];
      seg_before = rec_q.segs[seg_index_t'(req_index_q-SLOT_WIDTH'(SLOT_GAP))];
      engine_req.codeword_first = codeword_t'(seg_before.last + 1'b1);
      engine_req.codeword_last = codeword_t'(seg.first - 1'b1);
      engine_req.fetch_data = 1'b1;
      engine_req.fetch_ecc = 1'b0;
    end else begin
      seg = rec_q.segs[rec_q.last_seg];
      engine_req.codeword_first = codeword_t'(seg.last + 1'b1);
      engine_req.codeword_last = codeword_t'(end_word_q);
      engine_req.fetch_data = 1'b1;
      engine_req.fetch_ecc = 1'b0;
    end
    if (state_q == FIX_RETRY) begin
      engine_req.kind = JOB_RETRY;
      engine_req.codeword_first = codeword_t'(retry_now.first);
      engine_req.codeword_last = codeword_t'(retry_now.last);
      engine_req.fetch_data = 1'b1;
      engine_req.fetch_ecc = 1'b1;
      engine_order.gather = 1'b0;
    end
    engine_order.legacy = 1'b0;
    engine_order.data = engine_req.fetch_data;
    engine_order.data_first = stripe_index_t'(fifth_of({1'b0, engine_req.codeword_first, 2'b00}));
    engine_order.data_count = stripe_index_t'(fifth_of({1'b0, engine_req.codeword_last, 2'b11})) -
        engine_order.data_first + 1'b1;
    engine_order.ecc_first = ecc_index_t'(fifth_of({3'd0, engine_req.codeword_first}));
    skip_first = (state_q == FIX_RETRY) ? retry_skip_first :
        ((req_index_q < SLOT_WIDTH'(SLOT_GAP)) && (index != '0) &&
         (seg_before.last == seg.first));
    engine_order.word_first = word_t'(engine_req.codeword_first) + word_t'(skip_first);
    engine_order.word_last = word_t'(engine_req.codeword_last);
  end

  always_comb begin
    legacy_order = '0;
    legacy_order.legacy = 1'b1;
  end

  // Segments retried in order. A retry keeps the first word when it also
  // holds the corrected bytes of the run before.
  always_comb begin
    retry_seg = run_last_q;
    for (int index = SEGMENTS - 1; index >= 0; index--) begin
      if (retry_mask_q[index]) retry_seg = seg_index_t'(index);
    end
  end

  assign retry_now = rec_q.segs[retry_seg];
  assign retry_skip_first = (retry_seg == run_first_q) && (run_first_q != '0) &&
      (rec_q.segs[run_first_q-1'b1].last == retry_now.first);
  assign engine_req_valid = ((state_q == FIX_REQUEST) && slot_valid) ||
      ((state_q == FIX_EARLY) && (req_index_q < SLOT_WIDTH'(SLOT_GAP)) &&
       (seg_index_t'(req_index_q) <= rec_q.last_seg) && !record_valid) ||
      (state_q == FIX_RETRY);
  assign issue_engine = engine_req_valid && order_in_ready && log_in_ready &&
      (!ecc_chan_req_valid || chan_ecc_req_ready);
  assign issue_legacy = !issue_engine && legacy_valid && !engine_req_valid && order_in_ready &&
      (!ecc_chan_req_valid || chan_ecc_req_ready);
  assign legacy_pop = issue_legacy;
  assign req_fire = ecc_chan_req_valid && chan_ecc_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_chan_req_valid <= 1'b0;
    end else if (issue_engine || issue_legacy || req_fire) begin
      ecc_chan_req_valid <= issue_engine || issue_legacy;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_engine) begin
      ecc_chan_req <= engine_req;
    end else if (issue_legacy) begin
      ecc_chan_req <= legacy_head;
    end
  end

  // One fetch per failing segment: every first read of ECC stripes
  assign ecc_status_fetch = req_fire && ecc_chan_req.fetch_ecc &&
      (ecc_chan_req.kind == JOB_ECC_FETCH);

  rga_fifo #(
      .DEPTH (ORDER_DEPTH),
      .data_t(order_t)
  ) order (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(issue_engine || issue_legacy),
      .in_ready(order_in_ready),
      .in_data(issue_engine ? engine_order : legacy_order),
      .out_valid(order_valid),
      .out_ready(order_pop),
      .out_data(order_head),
      .fifo_count()
  );

  // Returned stripes, sorted by the request at the head of the order
  assign sink_in.ticket = ticket_t'(chan_ecc_job.tag);
  assign sink_in.beat   = chan_ecc_beat;

  rga_fifo #(
      .DEPTH (ECC_SINK_DEPTH),
      .data_t(ecc_sink_entry_t)
  ) sink (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(chan_ecc_beat_valid),
      .in_ready(ecc_chan_beat_ready),
      .in_data(sink_in),
      .out_valid(sink_valid),
      .out_ready(sink_pop),
      .out_data(sink_head),
      .fifo_count()
  );

  // A corrected word takes the buffer's write port, so stripes wait a cycle
  assign sink_pop = sink_valid && order_valid && !fix_write;
  assign order_pop = sink_pop && sink_head.beat.last;
  assign beat_data = order_head.data && (beat_count_q < order_head.data_count);
  assign request_done = order_pop && !order_head.legacy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_count_q <= '0;
      open_q       <= '0;
    end else begin
      if (sink_pop) begin
        beat_count_q <= sink_head.beat.last ? '0 : beat_count_q + 1'b1;
      end
      if (req_fire != order_pop) begin
        open_q <= req_fire ? open_q + 1'b1 : open_q - 1'b1;
      end
    end
  end

  rga_top_memory_ecc_buffer buffer (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(sink_pop && !order_head.legacy),
      .in_ecc(!beat_data),
      .in_request_first(beat_count_q == '0),
      .in_stripe(order_head.data_first + beat_count_q),
      .in_ecc_index(order_head.ecc_first +
                    ecc_index_t'(beat_count_q - (order_head.data ? order_head.data_count : '0))),
      .in_word_first(order_head.word_first),
      .in_word_last(order_head.word_last),
      .in_data(sink_head.beat.data),
      .fix_write(fix_write),
      .fix_word(result_word_q),
      .fix_data(fix_ecc_beat.data),
      .gather_read(gather_read),
      .gather_word(gather_word_q),
      .gather_ecc_index(gather_ecc_q),
      .gather_ecc_slot(gather_slot_q),
      .gather_codeword(gather_codeword),
      .resend_read(resend_read),
      .resend_stripe(resend_stripe_q),
      .resend_data(resend_data)
  );

  // Correction engine, one job at a time and one run of consecutive
  // failing segments at a time
  always_comb begin
    logic open;
    run_last = run_first_q;
    open = 1'b1;
    for (int index = 1; index < SEGMENTS; index++) begin
      if (open && (seg_index_t'(index) > run_first_q) && (seg_index_t'(index) <= rec_q.last_seg) &&
          (rec_q.segs[index].seg == rec_q.segs[index-1].seg + 1'b1)) begin
        run_last = seg_index_t'(index);
      end else if (seg_index_t'(index) > run_first_q) begin
        open = 1'b0;
      end
    end
  end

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
    end else begin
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
      if (request_done && order_head.gather) begin
        ready_valid_q <= 1'b1;
        ready_word_q  <= order_head.word_last;
      end
      unique case (state_q)
        FIX_IDLE: begin
          done_q        <= '0;
          ready_valid_q <= 1'b0;
          req_index_q   <= '0;
          retries_q     <= '0;
          if (record_valid) begin
            state_q <= FIX_LOAD;
          end else if (build_open_q) begin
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
          last_stripe_q <= stripe_index_t'(fifth_of(10'((rec_q.end_offset - 1'b1) >> 4)));
          has_rest_q    <= (rec_q.segs[rec_q.last_seg].last !=
                            word_t'((rec_q.end_offset - 1'b1) >> CODEWORD_SHIFT));
          req_total_q   <= REQUEST_COUNT_WIDTH'(rec_q.last_seg) + 1'b1 + gap_count +
              REQUEST_COUNT_WIDTH'(rec_q.segs[rec_q.last_seg].last !=
                                   word_t'((rec_q.end_offset - 1'b1) >> CODEWORD_SHIFT));
          resend_stripe_q <= rec_q.segs[0].stripe;
          resend_issued_all_q <= 1'b0;
          resend_early_q <= 1'b0;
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
            fix_req_sent_q      <= 1'b1;
            gather_word_q       <= run_head.first;
            gather_slot_q       <= 3'(run_head.first - word_t'(5 * fifth_of(10'(run_head.first))));
            gather_ecc_q        <= ecc_index_t'(fifth_of(10'(run_head.first)));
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
              if ((run_failed != '0) && !retried_q[run_first_q]) begin
                retried_q[run_first_q] <= 1'b1;
                retry_mask_q <= run_failed;
                state_q <= FIX_RETRY;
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
  assign ecc_fix_req.group = RS_GROUP_WIDTH'(run_head.first - word_t'(5 * fifth_of(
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

  assign ecc_fix_req.erase_valid = 1'b0;
  assign ecc_fix_req.erase_device = '0;

  assign gather_read = (state_q == FIX_GATHER) && fix_req_sent_q && !gather_issued_all_q &&
      gather_open && ((32'(codeword_count) + 32'(gather_valid_q)) < STREAM_DEPTH);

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
      .in_ready(),
      .in_data(gather_codeword),
      .out_valid(ecc_fix_codeword_valid),
      .out_ready(fix_ecc_codeword_ready),
      .out_data(ecc_fix_codeword),
      .fifo_count(codeword_count)
  );

  // Corrected words go back into the buffer. Lanes of segments that were
  // not corrected, and of other segments, carry the bytes as read.
  assign ecc_fix_beat_ready = (state_q == FIX_RESULT) && !log_busy_q && !poison_wait;
  assign fix_fire = fix_ecc_beat_valid && ecc_fix_beat_ready;
  assign fix_write = fix_fire && fix_ecc_beat.corrected;

  always_comb begin
    run_failed = '0;
    for (int index = 0; index < SEGMENTS; index++) begin
      if ((seg_index_t'(index) >= run_first_q) && (seg_index_t'(index) <= run_last_q) &&
          !fix_ecc_beat.unit_ok[seg_index_t'(index)-run_first_q]) begin
        run_failed[index] = 1'b1;
      end
    end
  end

  // Error events of a run, one segment a cycle: a corrected run with its
  // device and codewords on its first corrected segment, a retry, and a
  // segment that failed after its retry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_busy_q      <= 1'b0;
      log_index_q     <= '0;
      log_last_q      <= '0;
      log_ok_q        <= '0;
      log_final_q     <= 1'b0;
      log_first_ok_q  <= 1'b0;
      log_device_q    <= '0;
      log_codewords_q <= '0;
    end else if (fix_fire && fix_ecc_beat.last) begin
      log_busy_q      <= 1'b1;
      log_index_q     <= run_first_q;
      log_last_q      <= run_last_q;
      log_ok_q        <= ~run_failed;
      log_final_q     <= retried_q[run_first_q];
      log_first_ok_q  <= 1'b1;
      log_device_q    <= fix_ecc_beat.device;
      log_codewords_q <= fix_ecc_beat.fixed_codewords;
    end else if (log_busy_q && log_in_ready) begin
      log_index_q <= log_index_q + 1'b1;
      if (log_ok_q[log_index_q]) begin
        log_first_ok_q <= 1'b0;
      end
      if (log_index_q == log_last_q) begin
        log_busy_q <= 1'b0;
      end
    end
  end

  assign log_push = log_busy_q && (log_ok_q[log_index_q] ? log_first_ok_q : 1'b1);
  assign log_entry.kind = rec_q.job.kind;
  assign log_entry.sub = '0;
  assign log_entry.stripe = rec_q.slab.start_stripe +
      stripe_addr_t'(rec_q.segs[log_index_q].stripe);
  assign log_entry.seg = rec_q.segs[log_index_q].seg;
  assign log_entry.event_kind = log_ok_q[log_index_q] ? ERR_EVENT_CORRECTED :
      (log_final_q ? ERR_EVENT_UNCORRECTABLE : ERR_EVENT_RETRY);
  assign log_entry.device = log_ok_q[log_index_q] ? log_device_q : ERR_DEVICE_NONE;
  assign log_entry.codewords = log_ok_q[log_index_q] ? 7'(log_codewords_q) : '0;

  rga_fifo #(
      .DEPTH (2),
      .data_t(crc_log_t)
  ) log_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(log_push),
      .in_ready(log_in_ready),
      .in_data(log_entry),
      .out_valid(ecc_sub_log_valid),
      .out_ready(sub_ecc_log_ready),
      .out_data(ecc_sub_log),
      .fifo_count()
  );

  // One poison request per job, raised on the first beat of a retried run
  // that still fails. A request of an earlier job that has not been taken
  // holds the retried run's beats back.
  assign poison_wait  = ecc_sub_poison_valid && !poison_sent_q && retried_q[run_first_q];
  assign poison_raise = fix_fire && (run_failed != '0) && retried_q[run_first_q] && !poison_sent_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_sub_poison_valid <= 1'b0;
      poison_sent_q <= 1'b0;
    end else begin
      if (poison_raise) begin
        ecc_sub_poison_valid <= 1'b1;
      end else if (sub_ecc_poison_ready) begin
        ecc_sub_poison_valid <= 1'b0;
      end
      if (record_pop) begin
        poison_sent_q <= 1'b0;
      end else if (poison_raise) begin
        poison_sent_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (poison_raise) begin
      ecc_sub_poison.read <= (rec_q.job.kind == JOB_HOST_READ);
      ecc_sub_poison.tag <= rec_q.job.tag;
      ecc_sub_poison.start_stripe <= rec_q.slab.start_stripe;
    end
  end

  // The resend waits until the request is taken. The job's ticket names it
  // until then, and a host read's error line ends its reader registration,
  // which the hazard table must first have handed to the request.
  assign poison_hold = ecc_sub_poison_valid && poison_sent_q;

  // Resend from the first failing segment's stripe to the job's last. Once
  // the last run is known to need no retry, a stripe goes as soon as both
  // of its words are final, so the resend trails the corrected words.
  assign resend_word = word_t'(resend_stripe_q) + word_t'(resend_stripe_q[STRIPE_INDEX_WIDTH-1:2]);
  assign resend_words_final = ((resend_word + 1'b1) < result_word_q) ||
      (resend_word > run_tail.last);
  assign resend_read = ((state_q == FIX_RESEND) ||
                        ((state_q == FIX_RESULT) && resend_early_q && resend_words_final)) &&
      !resend_issued_all_q && all_done && !poison_hold &&
      ((32'(resend_count) + 32'(resend_valid_q)) < STREAM_DEPTH);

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
      .in_ready(),
      .in_data(resend_beat_in),
      .out_valid(ecc_sub_resend_valid),
      .out_ready(sub_ecc_resend_ready),
      .out_data(ecc_sub_resend_beat),
      .fifo_count(resend_count)
  );

  assign resend_done = ecc_sub_resend_valid && sub_ecc_resend_ready && ecc_sub_resend_beat.last;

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

  assign ecc_top_idle = !item_valid_q && !build_open_q && !record_valid && !legacy_valid &&
      !ecc_sub_log_valid && !log_busy_q && !ecc_sub_poison_valid &&
      !ecc_chan_req_valid && (open_q == '0) && !sink_valid && (state_q == FIX_IDLE);

endmodule
