// Error-path requests to the scheduler, the stripes they return and the buffer that keeps them
module rga_top_memory_ecc_fetch
  import rga_pkg::*;
  import rga_chan_pkg::*;
  import rga_integ_pkg::*;
  import rga_top_memory_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    // Requests of the correction engine and ECC-only requests
    input  logic                                  engine_fetch_req_valid,
    input  chan_ecc_req_t                         engine_fetch_req,
    input  ecc_order_t                            engine_fetch_order,
    input  logic                                  log_fetch_ready,
    output logic                                  fetch_engine_issue,
    input  logic                                  intake_issue_legacy_valid,
    output logic                                  issue_intake_legacy_ready,
    input  chan_ecc_req_t                         intake_issue_legacy,
    // Error-path requests to the scheduler
    output logic                                  ecc_chan_req_valid,
    input  logic                                  chan_ecc_req_ready,
    output chan_ecc_req_t                         ecc_chan_req,
    output logic                                  ecc_chan_req_legacy,
    // Stripes coming back
    input  logic                                  chan_ecc_beat_valid,
    output logic                                  ecc_chan_beat_ready,
    input  stripe_beat_t                          chan_ecc_beat,
    input  chan_ecc_req_t                         chan_ecc_job,
    // A request of the engine back in the buffer, with its last word
    output logic                                  fetch_engine_done,
    output logic                                  fetch_engine_done_gather,
    output ecc_word_t                             fetch_engine_done_word,
    // Last whole word of a correction's data request so far
    output logic                                  fetch_engine_progress,
    output ecc_word_t                             fetch_engine_progress_word,
    // Corrected words
    input  logic                                  engine_fetch_fix_write,
    input  ecc_word_t                             engine_fetch_fix_word,
    input  logic              [CODEWORD_BITS-1:0] engine_fetch_fix_data,
    // Codewords for correction
    input  logic                                  engine_fetch_gather_read,
    input  ecc_word_t                             engine_fetch_gather_word,
    input  ecc_index_t                            engine_fetch_gather_ecc_index,
    input  logic              [              2:0] engine_fetch_gather_ecc_slot,
    output logic              [ RS_SYMBOLS*8-1:0] fetch_engine_gather_codeword,
    // Stripes for the resend
    input  logic                                  engine_fetch_resend_read,
    input  ecc_stripe_index_t                     engine_fetch_resend_stripe,
    output stripe_data_t                          fetch_engine_resend_data,
    // Counts and activity
    output logic                                  ecc_status_fetch,
    output logic                                  fetch_ecc_idle
);

  localparam int unsigned ORDER_DEPTH = 8;

  typedef ecc_stripe_index_t stripe_index_t;

  ecc_order_t legacy_order;
  logic order_in_ready;
  logic issue_engine;
  logic issue_legacy;
  logic req_fire;
  logic sink_valid;
  ecc_sink_entry_t sink_in;
  ecc_sink_entry_t sink_head;
  logic sink_pop;
  logic order_valid;
  ecc_order_t order_head;
  logic order_pop;
  stripe_index_t beat_count_q;
  logic beat_data;
  stripe_index_t beat_stripe;
  ecc_word_t beat_word;
  logic [3:0] open_q;

  always_comb begin
    legacy_order = '0;
    legacy_order.legacy = 1'b1;
  end

  // The engine goes first, and ECC-only requests fill the gaps
  assign issue_engine = engine_fetch_req_valid && order_in_ready && log_fetch_ready &&
      (!ecc_chan_req_valid || chan_ecc_req_ready);
  assign issue_legacy = !issue_engine && intake_issue_legacy_valid && !engine_fetch_req_valid &&
      order_in_ready && (!ecc_chan_req_valid || chan_ecc_req_ready);
  assign issue_intake_legacy_ready = issue_legacy;
  assign fetch_engine_issue = issue_engine;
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
      ecc_chan_req <= engine_fetch_req;
    end else if (issue_legacy) begin
      ecc_chan_req <= intake_issue_legacy;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_chan_req_legacy <= 1'b0;
    end else if (issue_engine || issue_legacy) begin
      ecc_chan_req_legacy <= issue_legacy;
    end
  end

  // One fetch per failing segment: every first read of ECC stripes
  assign ecc_status_fetch = req_fire && ecc_chan_req.fetch_ecc &&
      (ecc_chan_req.kind == JOB_ECC_FETCH);

  rga_fifo #(
      .DEPTH (ORDER_DEPTH),
      .data_t(ecc_order_t)
  ) order (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(issue_engine || issue_legacy),
      .in_ready(order_in_ready),
      .in_data(issue_engine ? engine_fetch_order : legacy_order),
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
  assign sink_pop = sink_valid && order_valid && !engine_fetch_fix_write;
  assign order_pop = sink_pop && sink_head.beat.last;
  assign beat_data = order_head.data && (beat_count_q < order_head.data_count);
  assign fetch_engine_done = order_pop && !order_head.legacy;
  assign fetch_engine_done_gather = order_head.gather;
  assign fetch_engine_done_word = order_head.word_last;

  // Stripe t ends inside word t + t/4, or at the end of the next word when
  // t mod 4 is 3
  assign beat_stripe = order_head.data_first + beat_count_q;
  assign beat_word = ecc_word_t'(beat_stripe) + ecc_word_t'(beat_stripe[$bits(
      stripe_index_t
  )-1:2]) + ecc_word_t'(beat_stripe[1:0] == 2'd3);
  assign fetch_engine_progress = sink_pop && !order_head.legacy && order_head.progress && beat_data;
  assign fetch_engine_progress_word = (beat_word > order_head.word_last) ? order_head.word_last :
      beat_word;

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
      .fix_write(engine_fetch_fix_write),
      .fix_word(engine_fetch_fix_word),
      .fix_data(engine_fetch_fix_data),
      .gather_read(engine_fetch_gather_read),
      .gather_word(engine_fetch_gather_word),
      .gather_ecc_index(engine_fetch_gather_ecc_index),
      .gather_ecc_slot(engine_fetch_gather_ecc_slot),
      .gather_codeword(fetch_engine_gather_codeword),
      .resend_read(engine_fetch_resend_read),
      .resend_stripe(engine_fetch_resend_stripe),
      .resend_data(fetch_engine_resend_data)
  );

  assign fetch_ecc_idle = !ecc_chan_req_valid && (open_q == '0) && !sink_valid;

endmodule
