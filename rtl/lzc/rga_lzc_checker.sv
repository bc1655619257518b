// rga_lzc port handshakes, page order and credit checks
module rga_lzc_checker
  import rga_lzc_pkg::*;
(
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       pbuf_lzc_job_valid,
    input logic                                       pbuf_lzc_job_ready,
    input rga_pkg::evict_job_t                        pbuf_lzc_job,
    input logic                                       pbuf_lzc_line_valid,
    input logic                                       pbuf_lzc_line_ready,
    input rga_pkg::evict_line_t                       pbuf_lzc_line,
    input logic                                       lzc_enc_beat_valid,
    input logic                                       lzc_enc_beat_ready,
    input rga_pkg::lz_beat_t                          lzc_enc_beat,
    input lzc_side_t                                  lzc_enc_side,
    input logic                 [OUT_COUNT_WIDTH-1:0] in_flight,
    input logic                 [OUT_COUNT_WIDTH-1:0] out_count,
    input logic                 [                2:0] job_count,
    input logic                 [                2:0] pages_open,
    input logic                 [                1:0] line_count,
    input logic                                       beat_admit,
    input logic                                       pipe_advance
);

  import rga_pkg::LANE_MATCH;

  // Sender holds valid and data until the transfer
  job_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      pbuf_lzc_job_valid && !pbuf_lzc_job_ready |=> pbuf_lzc_job_valid && $stable(
      pbuf_lzc_job
  ));

  line_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      pbuf_lzc_line_valid && !pbuf_lzc_line_ready |=>
      pbuf_lzc_line_valid && $stable(
      pbuf_lzc_line
  ));

  beat_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      lzc_enc_beat_valid && !lzc_enc_beat_ready |=>
      lzc_enc_beat_valid && $stable(
      lzc_enc_beat
  ) && $stable(
      lzc_enc_side
  ));

  // Lines arrive 0 to 63 with last on 63, and beats leave 0 to 511
  logic [rga_pkg::LINE_INDEX_WIDTH-1:0] line_expected;
  logic [BEAT_WIDTH-1:0] beat_expected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_expected <= '0;
      beat_expected <= '0;
    end else begin
      if (pbuf_lzc_line_valid && pbuf_lzc_line_ready) begin
        line_expected <= line_expected + 1'b1;
      end
      if (lzc_enc_beat_valid && lzc_enc_beat_ready) begin
        beat_expected <= beat_expected + 1'b1;
      end
    end
  end

  line_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      pbuf_lzc_line_valid && pbuf_lzc_line_ready |->
      pbuf_lzc_line.line == line_expected && pbuf_lzc_line.last == (line_expected == '1));

  beat_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      lzc_enc_beat_valid |->
      lzc_enc_beat.beat == beat_expected && lzc_enc_beat.last == (beat_expected == '1));

  // Every kept match is legal
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    match_4k_legal_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        lzc_enc_beat_valid && lzc_enc_beat.lane_4k[lane].kind == LANE_MATCH |->
        lzc_enc_beat.lane_4k[lane].match_len >= len_t'(rga_pkg::MATCH_MIN)
        && lzc_enc_beat.lane_4k[lane].match_len <= len_t'(rga_pkg::MATCH_MAX)
        && lzc_enc_beat.lane_4k[lane].match_dist != '0);

    match_1k_legal_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        lzc_enc_beat_valid && lzc_enc_beat.lane_1k[lane].kind == LANE_MATCH |->
        lzc_enc_beat.lane_1k[lane].match_len >= len_t'(rga_pkg::MATCH_MIN)
        && lzc_enc_beat.lane_1k[lane].match_len <= len_t'(rga_pkg::MATCH_MAX)
        && lzc_enc_beat.lane_1k[lane].match_dist != '0
        && lzc_enc_beat.lane_1k[lane].match_dist < dist_t'(rga_pkg::CHUNK_1K_BYTES));
  end

  // Credit bounds the beats between admission and the output buffer read
  credit_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight <= OUT_COUNT_WIDTH'(OUT_DEPTH));

  buffer_within_credit_a :
  assert property (@(posedge clk) disable iff (!rst_n) out_count <= in_flight);

  // A page with lines still to come, or lines waiting, holds its job
  open_pages_have_jobs_a :
  assert property (@(posedge clk) disable iff (!rst_n) pages_open <= job_count);

  waiting_lines_have_job_a :
  assert property (@(posedge clk) disable iff (!rst_n) line_count != '0 |-> job_count != '0);

  admit_moves_pipe_a :
  assert property (@(posedge clk) disable iff (!rst_n) beat_admit |-> pipe_advance);

endmodule
