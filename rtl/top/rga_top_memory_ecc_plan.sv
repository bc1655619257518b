// Error-path request plan: the request in each slot of the engine's record, retries and runs
module rga_top_memory_ecc_plan
  import rga_pkg::*;
  import rga_chan_pkg::*;
  import rga_integ_pkg::*;
  import rga_top_memory_pkg::*;
#(
    localparam int unsigned SEGMENTS = ECC_SEGMENTS,
    localparam int unsigned SLOT_WIDTH = 4,
    localparam int unsigned REQUEST_COUNT_WIDTH = 4
) (
    // Engine state
    input  ecc_record_t                             engine_plan_record,
    input  logic                                    engine_plan_early,
    input  logic                                    engine_plan_request,
    input  logic                                    engine_plan_retry,
    input  logic                                    intake_plan_record_valid,
    input  logic          [         SLOT_WIDTH-1:0] engine_plan_slot,
    input  codeword_t                               engine_plan_class_codewords,
    input  ecc_word_t                               engine_plan_end_word,
    input  logic                                    engine_plan_has_rest,
    input  seg_index_t                              engine_plan_run_first,
    input  seg_index_t                              engine_plan_run_last,
    input  logic          [           SEGMENTS-1:0] engine_plan_retry_mask,
    // Request of the slot
    output logic                                    plan_engine_slot_valid,
    output logic                                    plan_fetch_req_valid,
    output chan_ecc_req_t                           plan_fetch_req,
    output ecc_order_t                              plan_fetch_order,
    output logic          [REQUEST_COUNT_WIDTH-1:0] plan_engine_gap_count,
    // Next retried segment and the run that starts at run_first
    output seg_index_t                              plan_engine_retry_seg,
    output seg_index_t                              plan_engine_run_last
);

  localparam int unsigned SLOT_GAP = SEGMENTS + 1;
  localparam int unsigned SLOT_REST = 2 * SEGMENTS;

  typedef ecc_word_t word_t;
  typedef ecc_stripe_index_t stripe_index_t;

  ecc_record_t rec_q;
  logic [SLOT_WIDTH-1:0] req_index_q;
  seg_index_t run_first_q;
  seg_index_t run_last_q;
  logic [SEGMENTS-1:0] retry_mask_q;
  logic [SEGMENTS-1:0] gap_before;
  logic [REQUEST_COUNT_WIDTH-1:0] gap_count;
  logic slot_valid;
  logic split;
  seg_index_t slot_seg;
  seg_index_t retry_seg;
  ecc_seg_t retry_now;
  logic retry_skip_first;
  seg_index_t run_last;

  assign rec_q = engine_plan_record;
  assign req_index_q = engine_plan_slot;
  assign run_first_q = engine_plan_run_first;
  assign run_last_q = engine_plan_run_last;
  assign retry_mask_q = engine_plan_retry_mask;

  // Requests of the record in the engine, in slots: data and ECC of each
  // failing segment in order, then the data between failing segments that
  // are not neighbours, then the data after the last one up to the job's
  // end. A segment that shares its first codeword with the one before
  // leaves that word as the earlier request wrote it.
  //
  // For a job of one or two segments, the first failing segment's ECC
  // stripes go in a request of their own (slot 0) ahead of its data, so its
  // codewords can be corrected as their data words come in. Jobs of four
  // segments keep one request per segment, because the scheduler holds
  // four error-path requests at a time.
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

  assign split = (rec_q.job.seg_log2 < SEG_LOG2_WIDTH'(2));
  assign slot_seg = (req_index_q == '0) ? '0 : seg_index_t'(req_index_q - 1'b1);

  always_comb begin
    slot_valid = 1'b0;
    if (req_index_q == '0) begin
      slot_valid = split;
    end else if (req_index_q < SLOT_WIDTH'(SLOT_GAP)) begin
      slot_valid = (slot_seg <= rec_q.last_seg);
    end else if (req_index_q < SLOT_WIDTH'(SLOT_REST)) begin
      slot_valid = gap_before[seg_index_t'(req_index_q-SLOT_WIDTH'(SLOT_GAP-1))];
    end else if (req_index_q == SLOT_WIDTH'(SLOT_REST)) begin
      slot_valid = engine_plan_has_rest;
    end
  end

  always_comb begin
    ecc_seg_t seg;
    ecc_seg_t seg_before;
    seg_index_t index;
    logic skip_first;
    index = slot_seg;
    seg = rec_q.segs[index];
    seg_before = rec_q.segs[index-1'b1];
    plan_fetch_req = '0;
    plan_fetch_req.kind = JOB_ECC_FETCH;
    plan_fetch_req.tag = rec_q.job.tag;
    plan_fetch_req.start_stripe = rec_q.slab.start_stripe;
    plan_fetch_req.codewords = engine_plan_class_codewords;
    plan_fetch_order = '0;
    if (req_index_q < SLOT_WIDTH'(SLOT_GAP)) begin
      plan_fetch_req.codeword_first = codeword_t'(seg.first);
      plan_fetch_req.codeword_last = codeword_t'(seg.last);
      plan_fetch_req.fetch_data = (req_index_q != '0);
      plan_fetch_req.fetch_ecc = (req_index_q != SLOT_WIDTH'(1)) || !split;
      plan_fetch_order.gather = (req_index_q != '0);
      plan_fetch_order.progress = (req_index_q == SLOT_WIDTH'(1)) && split;
    end else if (req_index_q < SLOT_WIDTH'(SLOT_REST)) begin
      seg = rec_q.segs[seg_index_t'(req_index_q-SLOT_WIDTH'(SLOT_GAP-1))];
      seg_before = rec_q.segs[seg_index_t'(req_index_q-SLOT_WIDTH'(SLOT_GAP))];
      plan_fetch_req.codeword_first = codeword_t'(seg_before.last + 1'b1);
      plan_fetch_req.codeword_last = codeword_t'(seg.first - 1'b1);
      plan_fetch_req.fetch_data = 1'b1;
      plan_fetch_req.fetch_ecc = 1'b0;
    end else begin
      seg = rec_q.segs[rec_q.last_seg];
      plan_fetch_req.codeword_first = codeword_t'(seg.last + 1'b1);
      plan_fetch_req.codeword_last = codeword_t'(engine_plan_end_word);
      plan_fetch_req.fetch_data = 1'b1;
      plan_fetch_req.fetch_ecc = 1'b0;
    end
    if (engine_plan_retry) begin
      plan_fetch_req.kind = JOB_RETRY;
      plan_fetch_req.codeword_first = codeword_t'(retry_now.first);
      plan_fetch_req.codeword_last = codeword_t'(retry_now.last);
      plan_fetch_req.fetch_data = 1'b1;
      plan_fetch_req.fetch_ecc = 1'b1;
      plan_fetch_order.gather = 1'b0;
    end
    plan_fetch_order.legacy = 1'b0;
    plan_fetch_order.data = plan_fetch_req.fetch_data;
    plan_fetch_order.data_first =
        stripe_index_t'(ecc_fifth_of({1'b0, plan_fetch_req.codeword_first, 2'b00}));
    plan_fetch_order.data_count =
        stripe_index_t'(ecc_fifth_of({1'b0, plan_fetch_req.codeword_last, 2'b11})) -
        plan_fetch_order.data_first + 1'b1;
    plan_fetch_order.ecc_first = ecc_index_t'(ecc_fifth_of({3'd0, plan_fetch_req.codeword_first}));
    skip_first = engine_plan_retry ? retry_skip_first :
        ((req_index_q < SLOT_WIDTH'(SLOT_GAP)) && (index != '0) &&
         (seg_before.last == seg.first));
    plan_fetch_order.word_first = word_t'(plan_fetch_req.codeword_first) + word_t'(skip_first);
    plan_fetch_order.word_last = word_t'(plan_fetch_req.codeword_last);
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
  assign plan_fetch_req_valid = (engine_plan_request && slot_valid) ||
      (engine_plan_early && (req_index_q < SLOT_WIDTH'(SLOT_GAP)) && slot_valid &&
       !intake_plan_record_valid) ||
      engine_plan_retry;

  // Run of consecutive failing segments from run_first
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

  assign plan_engine_slot_valid = slot_valid;
  assign plan_engine_gap_count  = gap_count;
  assign plan_engine_retry_seg  = retry_seg;
  assign plan_engine_run_last   = run_last;

endmodule
