// Error-path intake: failing segments and job ends into records and ECC-only requests
module rga_top_memory_ecc_intake
  import rga_pkg::*;
  import rga_chan_pkg::*;
  import rga_integ_pkg::*;
  import rga_top_memory_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    // Failing segments and job ends from read-side integrity
    input  logic          integ_ecc_fetch_valid,
    output logic          ecc_integ_fetch_ready,
    input  ecc_fetch_t    integ_ecc_fetch,
    input  logic          integ_ecc_status_valid,
    output logic          ecc_integ_status_ready,
    input  rd_status_t    integ_ecc_status,
    // Closed records of corrected jobs
    output logic          intake_engine_record_valid,
    input  logic          engine_intake_record_ready,
    output ecc_record_t   intake_engine_record,
    // Record still being collected
    output logic          intake_engine_build_open,
    output ecc_record_t   intake_engine_build,
    // ECC-only requests of other jobs
    output logic          intake_issue_legacy_valid,
    input  logic          issue_intake_legacy_ready,
    output chan_ecc_req_t intake_issue_legacy,
    output logic          intake_ecc_idle
);

  localparam int unsigned RECORD_DEPTH = ECC_RECORD_DEPTH;
  localparam int unsigned LEGACY_DEPTH = ECC_LEGACY_DEPTH;
  localparam int unsigned CODEWORD_SHIFT = 6;

  typedef ecc_expanded_t expanded_t;
  typedef ecc_word_t word_t;
  typedef ecc_stripe_index_t stripe_index_t;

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
  ecc_seg_t item_seg;
  logic build_open_q;
  ecc_record_t build_q;
  ecc_record_t record_in;
  logic record_push;
  logic record_in_ready;
  logic legacy_push;
  logic legacy_in_ready;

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
                 !integ_ecc_status.pass.resend && (integ_ecc_status.tag == collect_tag_q)) begin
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
      item_offset_q <= ecc_offset_of(
          stripe_index_t'(integ_ecc_fetch.seg_stripe),
          stripe_index_t'(integ_ecc_fetch.slab.start_stripe),
          expanded_t'(integ_ecc_fetch.seg_lane)
      );
      item_fifths_q <= ecc_fifth_of(10'(integ_ecc_fetch.slab.slab_class));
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
      !item_status_data_q.pass.resend && (item_status_data_q.tag == build_q.job.tag);
  assign item_ready = !item_valid_q || (legacy_push ? legacy_in_ready :
                                        (record_push ? record_in_ready : 1'b1));
  assign item_fire = item_valid_q && item_ready;

  always_comb begin
    record_in = build_q;
    record_in.end_offset = ecc_offset_of(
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
      .data_t(ecc_record_t)
  ) records (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(record_push),
      .in_ready(record_in_ready),
      .in_data(record_in),
      .out_valid(intake_engine_record_valid),
      .out_ready(engine_intake_record_ready),
      .out_data(intake_engine_record),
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
      .out_valid(intake_issue_legacy_valid),
      .out_ready(issue_intake_legacy_ready),
      .out_data(intake_issue_legacy),
      .fifo_count()
  );

  assign intake_engine_build_open = build_open_q;
  assign intake_engine_build = build_q;
  assign intake_ecc_idle = !item_valid_q && !build_open_q && !intake_engine_record_valid &&
      !intake_issue_legacy_valid;

endmodule
