// One compression lane: stream order from the page buffer, the job and mask
// that ride with the last beat, and the page count
module rga_top_compress_lane_checker
  import rga_pkg::*;
  import rga_top_compress_pkg::*;
(
    input logic                                                   clk,
    input logic                                                   rst_n,
    input logic                                                   front_lane_line_valid,
    input logic                                                   lane_front_line_ready,
    input rga_pbuf_pkg::pbuf_stream_line_t                        front_lane_line,
    input logic                                                   lzc_enc_beat_valid,
    input lz_beat_t                                               lzc_enc_beat,
    input rga_lzc_pkg::lzc_side_t                                 lzc_enc_side,
    input logic                                                   adapt_enc_job_valid,
    input logic                                                   enc_adapt_job_ready,
    input logic                                                   adapt_enc_beat_valid,
    input logic                                                   enc_adapt_beat_ready,
    input logic                                                   stream_enc_poison_valid,
    input page_poison_t                                           stream_enc_poison,
    input logic                                                   page_enter,
    input logic                                                   page_commit,
    input logic                                                   page_withdraw,
    input logic                            [LANE_PAGES_WIDTH-1:0] pages_q
);

  // Page-buffer stream: lines 0 to 63 in order, held until taken
  line_t line_expected_q;
  page_t page_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_expected_q <= '0;
    end else if (front_lane_line_valid && lane_front_line_ready) begin
      line_expected_q <= front_lane_line.last ? '0 : line_expected_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (front_lane_line_valid && lane_front_line_ready) begin
      page_q <= front_lane_line.page;
    end
  end

  line_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      front_lane_line_valid && !lane_front_line_ready |=>
      front_lane_line_valid && $stable(
      front_lane_line
  ));

  line_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      front_lane_line_valid && lane_front_line_ready |->
      front_lane_line.line == line_expected_q &&
      front_lane_line.last == (front_lane_line.line == line_t'(LINES_PER_PAGE - 1)));

  line_page_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      front_lane_line_valid && lane_front_line_ready && line_expected_q != '0 |->
      front_lane_line.page == page_q);

  // The encoder takes job and mask exactly with the last beat
  job_with_last_beat_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (adapt_enc_job_valid && enc_adapt_job_ready) ==
      (adapt_enc_beat_valid && enc_adapt_beat_ready && lzc_enc_beat.last));

  mask_page_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      lzc_enc_beat_valid && lzc_enc_beat.last && stream_enc_poison_valid |->
      stream_enc_poison.page == lzc_enc_side.job.page);

  // Page count
  pages_no_wrap_a :
  assert property (@(posedge clk) disable iff (!rst_n) page_enter |-> pages_q != '1);

  pages_no_underflow_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      page_commit || page_withdraw |->
      pages_q >= LANE_PAGES_WIDTH'(page_commit) + LANE_PAGES_WIDTH'(page_withdraw));

endmodule
