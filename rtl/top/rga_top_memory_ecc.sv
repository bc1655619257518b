// ECC fetch of one subchannel. A failing segment's request from read-side
// integrity becomes a scheduler request for the ECC stripes of every codeword
// that holds the segment's stored bytes, in two registered stages (byte range
// and slab size, then codeword range). The ECC beats that come back wait in
// a small queue with their job's ticket, which applies backpressure to the
// scheduler, and are released once counted.
module rga_top_memory_ecc
  import rga_pkg::*;
  import rga_chan_pkg::*;
  import rga_integ_pkg::*;
  import rga_top_memory_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    // Failing segments from read-side integrity
    input  logic          integ_ecc_fetch_valid,
    output logic          ecc_integ_fetch_ready,
    input  ecc_fetch_t    integ_ecc_fetch,
    // Error-path requests to the scheduler
    output logic          ecc_chan_req_valid,
    input  logic          chan_ecc_req_ready,
    output chan_ecc_req_t ecc_chan_req,
    // ECC stripes coming back
    input  logic          chan_ecc_beat_valid,
    output logic          ecc_chan_beat_ready,
    input  stripe_beat_t  chan_ecc_beat,
    input  chan_ecc_req_t chan_ecc_job,
    // Counts and activity
    output logic          ecc_status_fetch,
    output logic          ecc_top_idle
);

  localparam int unsigned CODEWORD_SHIFT = 6;
  localparam int unsigned RECIPROCAL_5 = 205;
  localparam int unsigned RECIPROCAL_SHIFT = 10;
  localparam int unsigned PRODUCT_WIDTH = SLAB_CLASS_WIDTH + 8;
  localparam int unsigned DELTA_WIDTH = SLAB_CLASS_WIDTH;
  localparam int unsigned OPEN_WIDTH = 6;

  typedef logic [EXPANDED_LEN_WIDTH-1:0] expanded_t;
  typedef logic [DELTA_WIDTH-1:0] delta_t;

  // Segment position in the expanded block and the slab's class split
  typedef struct packed {
    read_tag_t tag;
    stripe_addr_t start_stripe;
    slab_class_t slab_class;
    slab_class_t class_fifths;
    expanded_t seg_offset;
    chunk_len_t seg_bytes;
  } ecc_range_t;

  logic range_valid_q;
  ecc_range_t range_d;
  ecc_range_t range_q;
  logic range_load;
  logic req_load;
  chan_ecc_req_t req_d;
  logic req_fire;

  // Returned stripes
  logic sink_valid;
  ecc_sink_entry_t sink_in;
  ecc_sink_entry_t sink_head;
  logic sink_release;
  logic [OPEN_WIDTH-1:0] open_q;
  logic fetch_done;

  // floor(x / 5) for a slab class, exact below 1024
  function automatic slab_class_t fifth_of(input slab_class_t value);
    logic [PRODUCT_WIDTH-1:0] product;
    product = PRODUCT_WIDTH'(value) * PRODUCT_WIDTH'(RECIPROCAL_5);
    return slab_class_t'(product >> RECIPROCAL_SHIFT);
  endfunction

  // Byte range of the segment, at 64 + 16 bytes a stripe. The slab spans at
  // most 65 stripes, so the low bits of the two stripe addresses give the
  // stripe distance.
  always_comb begin
    delta_t stripe_delta;
    stripe_delta = delta_t'(integ_ecc_fetch.seg_stripe) -
        delta_t'(integ_ecc_fetch.slab.start_stripe);
    range_d.tag = integ_ecc_fetch.tag;
    range_d.start_stripe = integ_ecc_fetch.slab.start_stripe;
    range_d.slab_class = integ_ecc_fetch.slab.slab_class;
    range_d.class_fifths = fifth_of(integ_ecc_fetch.slab.slab_class);
    range_d.seg_offset = (expanded_t'(stripe_delta) << 6) + (expanded_t'(stripe_delta) << 4) +
        expanded_t'(integ_ecc_fetch.seg_lane);
    range_d.seg_bytes = integ_ecc_fetch.seg_bytes;
  end

  // Codeword range. A class of 5k holds 5k codewords and any other class c
  // holds at most c - 1, and both give the scheduler the right data stripe
  // count, which is all it takes the codeword count for.
  always_comb begin
    expanded_t   seg_end;
    slab_class_t class_whole;
    seg_end = range_q.seg_offset + expanded_t'(range_q.seg_bytes) - expanded_t'(1);
    class_whole = (range_q.class_fifths << 2) + range_q.class_fifths;
    req_d.kind = JOB_ECC_FETCH;
    req_d.tag = range_q.tag;
    req_d.start_stripe = range_q.start_stripe;
    req_d.codewords = (class_whole == range_q.slab_class) ? codeword_t'(range_q.slab_class) :
        codeword_t'(range_q.slab_class - 1'b1);
    req_d.codeword_first = codeword_t'(range_q.seg_offset >> CODEWORD_SHIFT);
    req_d.codeword_last = codeword_t'(seg_end >> CODEWORD_SHIFT);
    req_d.fetch_data = 1'b0;
    req_d.fetch_ecc = 1'b1;
  end

  // Two-stage pipeline
  assign req_fire = ecc_chan_req_valid && chan_ecc_req_ready;
  assign req_load = range_valid_q && (!ecc_chan_req_valid || chan_ecc_req_ready);
  assign ecc_integ_fetch_ready = !range_valid_q || req_load;
  assign range_load = integ_ecc_fetch_valid && ecc_integ_fetch_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      range_valid_q <= 1'b0;
    end else if (range_load || req_load) begin
      range_valid_q <= range_load;
    end
  end

  always_ff @(posedge clk) begin
    if (range_load) begin
      range_q <= range_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_chan_req_valid <= 1'b0;
    end else if (req_load || req_fire) begin
      ecc_chan_req_valid <= req_load;
    end
  end

  always_ff @(posedge clk) begin
    if (req_load) begin
      ecc_chan_req <= req_d;
    end
  end

  assign ecc_status_fetch = req_fire;

  // Returned stripes wait here for the correction step
  assign sink_in.ticket = ticket_t'(chan_ecc_job.tag);
  assign sink_in.beat = chan_ecc_beat;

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
      .out_ready(sink_release),
      .out_data(sink_head),
      .fifo_count()
  );

  assign sink_release = sink_valid;

  // Fetches sent and not yet back
  assign fetch_done   = sink_release && sink_head.beat.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
    end else if (req_fire != fetch_done) begin
      open_q <= req_fire ? open_q + 1'b1 : open_q - 1'b1;
    end
  end

  assign ecc_top_idle = !range_valid_q && !ecc_chan_req_valid && (open_q == '0) && !sink_valid;

endmodule
