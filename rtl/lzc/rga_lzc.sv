// Fused dual-stream LZ compressor. A page streams in at 8 bytes per cycle and
// every byte is matched against one shared window: a 256-byte near window
// compared exhaustively and a hashed far window over the whole page. Two
// parsers take the 4 KB stream and the 1 KB-bounded stream from the same
// candidates, and each stream is shaped against the LZ4 decoder cycle model
// before its beats leave in order, one per 8 page bytes.
module rga_lzc
  import rga_lzc_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 pbuf_lzc_job_valid,
    output logic                 pbuf_lzc_job_ready,
    input  rga_pkg::evict_job_t  pbuf_lzc_job,
    input  logic                 pbuf_lzc_line_valid,
    output logic                 pbuf_lzc_line_ready,
    input  rga_pkg::evict_line_t pbuf_lzc_line,
    output logic                 lzc_enc_beat_valid,
    input  logic                 lzc_enc_beat_ready,
    output rga_pkg::lz_beat_t    lzc_enc_beat,
    output lzc_side_t            lzc_enc_side,
    input  logic                 enc_lzc_hist_read,
    input  hist_addr_t           enc_lzc_hist_addr,
    output hist_counts_t         lzc_enc_hist_counts,
    output logic                 lzc_enc_hist_done_valid,
    output hist_done_t           lzc_enc_hist_done,
    input  logic                 enc_lzc_hist_release
);

  localparam int unsigned STAGES = 13;
  localparam int unsigned JOB_DEPTH = 4;
  localparam int unsigned LINE_DEPTH = 2;
  localparam int unsigned JOB_COUNT_WIDTH = $clog2(JOB_DEPTH + 1);
  localparam int unsigned LINE_COUNT_WIDTH = $clog2(LINE_DEPTH + 1);
  localparam int unsigned PIPE_COUNT_WIDTH = $clog2(OUT_DEPTH + 1);

  // Page jobs
  rga_pkg::evict_job_t job_head;
  logic job_valid;
  logic job_pop;
  logic job_push;
  logic [JOB_COUNT_WIDTH-1:0] job_count;

  assign job_push = pbuf_lzc_job_valid && pbuf_lzc_job_ready;

  rga_fifo #(
      .DEPTH (JOB_DEPTH),
      .data_t(rga_pkg::evict_job_t)
  ) job_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(pbuf_lzc_job_valid),
      .in_ready(pbuf_lzc_job_ready),
      .in_data(pbuf_lzc_job),
      .out_valid(job_valid),
      .out_ready(job_pop),
      .out_data(job_head),
      .fifo_count(job_count)
  );

  // Lines are taken only for a page whose job is in, and only once the
  // histogram counter RAMs have been cleared after reset
  logic hist_cleared;
  logic [JOB_COUNT_WIDTH-1:0] pages_open;
  logic line_push;
  logic line_fifo_ready;
  logic line_page_done;

  assign pbuf_lzc_line_ready = line_fifo_ready && (pages_open != '0) && hist_cleared;
  assign line_push = pbuf_lzc_line_valid && pbuf_lzc_line_ready;
  assign line_page_done = line_push && pbuf_lzc_line.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pages_open <= '0;
    end else if (job_push != line_page_done) begin
      pages_open <= job_push ? pages_open + 1'b1 : pages_open - 1'b1;
    end
  end

  rga_pkg::evict_line_t line_head;
  logic line_valid;
  logic line_pop;
  logic [LINE_COUNT_WIDTH-1:0] line_count;

  rga_fifo #(
      .DEPTH (LINE_DEPTH),
      .data_t(rga_pkg::evict_line_t)
  ) line_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(pbuf_lzc_line_valid && (pages_open != '0) && hist_cleared),
      .in_ready(line_fifo_ready),
      .in_data(pbuf_lzc_line),
      .out_valid(line_valid),
      .out_ready(line_pop),
      .out_data(line_head),
      .fifo_count(line_count)
  );

  // Beat admission against the output buffer credit
  logic [LANE_INDEX_WIDTH-1:0] line_part;
  logic [PIPE_COUNT_WIDTH-1:0] in_flight;
  logic out_read_issue;
  logic beat_admit;
  logic [BEAT_DATA_WIDTH-1:0] admit_data;
  beat_info_t admit_info;
  logic page_nonzero;
  logic admit_nonzero;
  logic page_parity;
  logic after_last;
  logic pipe_busy;
  logic pipe_advance;

  assign beat_admit = line_valid && (in_flight < PIPE_COUNT_WIDTH'(OUT_DEPTH));
  assign line_pop = beat_admit && (line_part == LANE_INDEX_WIDTH'(LANES - 1));
  assign admit_data = line_head.data[BEAT_DATA_WIDTH*line_part+:BEAT_DATA_WIDTH];
  assign admit_nonzero = (|admit_data) || (page_nonzero && {line_head.line, line_part} != '0);
  assign admit_info = '{
          beat: {line_head.line, line_part},
          last: line_head.last && (line_part == LANE_INDEX_WIDTH'(LANES - 1)),
          zero: !admit_nonzero,
          parity: page_parity
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_part <= '0;
      page_nonzero <= 1'b0;
      page_parity <= 1'b0;
      after_last <= 1'b1;
      in_flight <= '0;
    end else begin
      if (beat_admit) begin
        line_part <= line_part + 1'b1;
        page_nonzero <= admit_nonzero;
        after_last <= admit_info.last;
        if (admit_info.last) begin
          page_parity <= !page_parity;
        end
      end
      if (beat_admit != out_read_issue) begin
        in_flight <= beat_admit ? in_flight + 1'b1 : in_flight - 1'b1;
      end
    end
  end

  // Inside a page the pipeline moves only with new beats, so lookahead always
  // sees the next beat; after a page's last beat it drains on its own
  assign pipe_advance = beat_admit || (after_last && pipe_busy);

  // Beat pipeline
  logic [STAGES-1:0] beat_valid_s;
  beat_info_t [STAGES-1:0] beat_info_s;
  logic [STAGES-1:0][BEAT_DATA_WIDTH-1:0] beat_data_s;

  assign pipe_busy = |beat_valid_s;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_s <= '0;
    end else if (pipe_advance) begin
      beat_valid_s <= {beat_valid_s[STAGES-2:0], beat_admit};
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_advance) begin
      beat_info_s <= {beat_info_s[STAGES-2:0], admit_info};
      beat_data_s <= {beat_data_s[STAGES-2:0], admit_data};
    end
  end

  // Far window
  logic [LOOKAHEAD_LANES-1:0] far_hits_s7;
  dist_t far_dist_s7;

  rga_lzc_far far (
      .clk(clk),
      .rst_n(rst_n),
      .pipe_advance(pipe_advance),
      .beat_valid_s0(beat_valid_s[0]),
      .beat_info_s0(beat_info_s[0]),
      .beat_data_s0(beat_data_s[0]),
      .beat_valid_s1(beat_valid_s[1]),
      .beat_info_s1(beat_info_s[1]),
      .beat_data_s1(beat_data_s[1]),
      .beat_data_s5(beat_data_s[5]),
      .beat_data_s6(beat_data_s[6]),
      .far_hits_s7(far_hits_s7),
      .far_dist_s7(far_dist_s7)
  );

  // Near window
  near_hits_t near_hits_s7;

  rga_lzc_near near (
      .clk(clk),
      .rst_n(rst_n),
      .pipe_advance(pipe_advance),
      .beat_valid_s6(beat_valid_s[6]),
      .beat_first_s6(beat_info_s[6].beat == '0),
      .beat_data_s6(beat_data_s[6]),
      .near_hits_s7(near_hits_s7)
  );

  // Column history for lookahead and extension
  near_hits_t near_hits_s8;
  near_hits_t near_hits_s9;
  near_hits_t near_hits_s10;
  logic [LOOKAHEAD_LANES-1:0] far_hits_s8;
  logic [LANES-1:0] far_hits_s9;
  logic [LANES-1:0] far_hits_s10;
  dist_t far_dist_s8;
  dist_t far_dist_s9;
  dist_t far_dist_s10;

  always_ff @(posedge clk) begin
    if (pipe_advance) begin
      near_hits_s8  <= near_hits_s7;
      near_hits_s9  <= near_hits_s8;
      near_hits_s10 <= near_hits_s9;
      far_hits_s8   <= far_hits_s7;
      far_hits_s9   <= far_hits_s8[LANES-1:0];
      far_hits_s10  <= far_hits_s9[LANES-1:0];
      far_dist_s8   <= far_dist_s7;
      far_dist_s9   <= far_dist_s8;
      far_dist_s10  <= far_dist_s9;
    end
  end

  // Lane candidates
  cand_t [LANES-1:0] cand_4k_s10;
  cand_t [LANES-1:0] cand_1k_s10;

  rga_lzc_cand cand (
      .clk(clk),
      .pipe_advance(pipe_advance),
      .beat_info_s8(beat_info_s[8]),
      .near_hits_s8(near_hits_s8),
      .near_hits_s7(near_hits_s7),
      .far_hits_s8(far_hits_s8),
      .far_dist_s8(far_dist_s8),
      .cand_4k_s10(cand_4k_s10),
      .cand_1k_s10(cand_1k_s10)
  );

  // Parsers
  lane_kinds_t kinds_4k_s12;
  lane_kinds_t kinds_1k_s12;
  match_event_t [EVENTS_PER_BEAT-1:0] events_4k_s12;
  match_event_t [EVENTS_PER_BEAT-1:0] events_1k_s12;

  rga_lzc_parse #(
      .BLOCK_BYTES(rga_pkg::PAGE_BYTES)
  ) parse_4k (
      .clk(clk),
      .rst_n(rst_n),
      .pipe_advance(pipe_advance),
      .beat_valid_s10(beat_valid_s[10]),
      .beat_info_s10(beat_info_s[10]),
      .cand_s10(cand_4k_s10),
      .near_hits_s9(near_hits_s9),
      .far_hits_s9(far_hits_s9),
      .far_dist_s9(far_dist_s9),
      .near_hits_s10(near_hits_s10),
      .far_hits_s10(far_hits_s10),
      .far_dist_s10(far_dist_s10),
      .beat_valid_s11(beat_valid_s[11]),
      .beat_info_s11(beat_info_s[11]),
      .kinds_s12(kinds_4k_s12),
      .events_s12(events_4k_s12)
  );

  rga_lzc_parse #(
      .BLOCK_BYTES(rga_pkg::CHUNK_1K_BYTES)
  ) parse_1k (
      .clk(clk),
      .rst_n(rst_n),
      .pipe_advance(pipe_advance),
      .beat_valid_s10(beat_valid_s[10]),
      .beat_info_s10(beat_info_s[10]),
      .cand_s10(cand_1k_s10),
      .near_hits_s9(near_hits_s9),
      .far_hits_s9(far_hits_s9),
      .far_dist_s9(far_dist_s9),
      .near_hits_s10(near_hits_s10),
      .far_hits_s10(far_hits_s10),
      .far_dist_s10(far_dist_s10),
      .beat_valid_s11(beat_valid_s[11]),
      .beat_info_s11(beat_info_s[11]),
      .kinds_s12(kinds_1k_s12),
      .events_s12(events_1k_s12)
  );

  // Shaping
  record_index_t [EVENTS_PER_BEAT-1:0] record_index_4k;
  record_index_t [EVENTS_PER_BEAT-1:0] record_index_1k;
  match_record_t [EVENTS_PER_BEAT-1:0] record_4k;
  match_record_t [EVENTS_PER_BEAT-1:0] record_1k;
  logic [RECORD_INDEX_WIDTH:0] decided_count_4k;
  logic [RECORD_INDEX_WIDTH:0] decided_count_1k;

  rga_lzc_shape #(
      .BLOCK_BYTES(rga_pkg::PAGE_BYTES)
  ) shape_4k (
      .clk(clk),
      .rst_n(rst_n),
      .pipe_advance(pipe_advance),
      .beat_valid_s12(beat_valid_s[12]),
      .beat_info_s12(beat_info_s[12]),
      .events_s12(events_4k_s12),
      .record_read_index(record_index_4k),
      .record_read(record_4k),
      .decided_count(decided_count_4k)
  );

  rga_lzc_shape #(
      .BLOCK_BYTES(rga_pkg::CHUNK_1K_BYTES)
  ) shape_1k (
      .clk(clk),
      .rst_n(rst_n),
      .pipe_advance(pipe_advance),
      .beat_valid_s12(beat_valid_s[12]),
      .beat_info_s12(beat_info_s[12]),
      .events_s12(events_1k_s12),
      .record_read_index(record_index_1k),
      .record_read(record_1k),
      .decided_count(decided_count_1k)
  );

  // Output buffer
  out_entry_t entry_s12;
  logic [OUT_COUNT_WIDTH-1:0] out_count;
  logic out_final_valid;
  rga_pkg::lz_beat_t out_final_beat;
  logic out_beat_valid;
  logic out_beat_ready;
  logic hist_room;
  logic hist_hold_q;

  // Beats stop while the histogram counters have no bank for them. The hold
  // changes only between transfers, so an offered beat stays offered.
  assign lzc_enc_beat_valid = out_beat_valid && !hist_hold_q;
  assign out_beat_ready = lzc_enc_beat_ready && !hist_hold_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_hold_q <= 1'b1;
    end else if (!(lzc_enc_beat_valid && !lzc_enc_beat_ready)) begin
      hist_hold_q <= !hist_room;
    end
  end

  assign entry_s12 = '{
          data: beat_data_s[12],
          kinds_4k: kinds_4k_s12,
          kinds_1k: kinds_1k_s12,
          beat: beat_info_s[12].beat,
          last: beat_info_s[12].last,
          zero: beat_info_s[12].zero
      };

  rga_lzc_out out (
      .clk(clk),
      .rst_n(rst_n),
      .pipe_advance(pipe_advance),
      .beat_valid_s12(beat_valid_s[12]),
      .entry_s12(entry_s12),
      .decided_count_4k(decided_count_4k),
      .decided_count_1k(decided_count_1k),
      .record_index_4k(record_index_4k),
      .record_index_1k(record_index_1k),
      .record_4k(record_4k),
      .record_1k(record_1k),
      .job_valid(job_valid),
      .job_head(job_head),
      .job_pop(job_pop),
      .out_read_issue(out_read_issue),
      .out_count(out_count),
      .out_final_valid(out_final_valid),
      .out_final_beat(out_final_beat),
      .lzc_enc_beat_valid(out_beat_valid),
      .lzc_enc_beat_ready(out_beat_ready),
      .lzc_enc_beat(lzc_enc_beat),
      .lzc_enc_side(lzc_enc_side)
  );

  // Deflate histograms. The final beat is registered first, because the lane
  // rewrite and the symbol counters do not fit in one cycle together.
  logic hist_beat_valid_h;
  rga_pkg::lz_beat_t hist_beat_h;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_beat_valid_h <= 1'b0;
    end else begin
      hist_beat_valid_h <= out_final_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (out_final_valid) begin
      hist_beat_h <= out_final_beat;
    end
  end

  rga_lzc_hist hist (
      .clk(clk),
      .rst_n(rst_n),
      .beat_valid(hist_beat_valid_h),
      .beat(hist_beat_h),
      .hist_room(hist_room),
      .hist_cleared(hist_cleared),
      .enc_lzc_hist_read(enc_lzc_hist_read),
      .enc_lzc_hist_addr(enc_lzc_hist_addr),
      .lzc_enc_hist_counts(lzc_enc_hist_counts),
      .lzc_enc_hist_done_valid(lzc_enc_hist_done_valid),
      .lzc_enc_hist_done(lzc_enc_hist_done),
      .enc_lzc_hist_release(enc_lzc_hist_release)
  );

endmodule
