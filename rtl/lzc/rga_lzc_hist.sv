// Deflate histograms of the final token streams, for the encoder. The 4 KB
// stream is counted per page and the 1 KB stream per chunk, and each closed
// histogram is copied into a RAM that holds two pages, then announced.
module rga_lzc_hist
  import rga_lzc_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              beat_valid,
    input  rga_pkg::lz_beat_t beat,
    input  logic              enc_lzc_hist_read,
    input  hist_addr_t        enc_lzc_hist_addr,
    output hist_counts_t      lzc_enc_hist_counts,
    output logic              lzc_enc_hist_done_valid,
    output hist_done_t        lzc_enc_hist_done
);

  localparam int unsigned WORD_INDEX_WIDTH = HIST_WORD_WIDTH;
  localparam int unsigned SET_WORDS = 80;
  localparam int unsigned PAGE_WORDS = HIST_SETS * SET_WORDS;
  localparam int unsigned RAM_DEPTH = 2 * PAGE_WORDS;
  localparam int unsigned RAM_ADDR_WIDTH = $clog2(RAM_DEPTH);
  localparam int unsigned RAM_WIDTH = $bits(hist_counts_t);
  localparam int unsigned BEATS_PER_CHUNK = rga_pkg::CHUNK_1K_BYTES / LANES;

  // RAM word of a page, set and word: page * 400 + set * 80 + word, with one
  // spare word per set so the set offset is two shifts
  function automatic logic [RAM_ADDR_WIDTH-1:0] ram_addr(input logic page,
                                                         input logic [HIST_SET_WIDTH-1:0] set,
                                                         input logic [WORD_INDEX_WIDTH-1:0] word);
    ram_addr = (page ? RAM_ADDR_WIDTH'(PAGE_WORDS) : '0)
        + (RAM_ADDR_WIDTH'(set) << 6) + (RAM_ADDR_WIDTH'(set) << 4) + RAM_ADDR_WIDTH'(word);
  endfunction

  logic drain_valid_4k;
  logic drain_grant_4k;
  logic [WORD_INDEX_WIDTH-1:0] drain_word_4k;
  hist_counts_t drain_counts_4k;
  logic drain_page_4k;
  logic [HIST_SET_WIDTH-1:0] drain_set_4k;
  logic drain_done_4k;
  logic drain_valid_1k;
  logic drain_grant_1k;
  logic [WORD_INDEX_WIDTH-1:0] drain_word_1k;
  hist_counts_t drain_counts_1k;
  logic drain_page_1k;
  logic [HIST_SET_WIDTH-1:0] drain_set_1k;
  logic drain_done_1k;

  rga_lzc_hist_count #(
      .BLOCK_BEATS(rga_pkg::LZC_BEATS_PER_PAGE)
  ) count_4k (
      .clk(clk),
      .rst_n(rst_n),
      .beat_valid(beat_valid),
      .beat_data(beat.data),
      .beat_lanes(beat.lane_4k),
      .beat_index(beat.beat),
      .beat_last(beat.last),
      .drain_valid(drain_valid_4k),
      .drain_grant(drain_grant_4k),
      .drain_word(drain_word_4k),
      .drain_counts(drain_counts_4k),
      .drain_page(drain_page_4k),
      .drain_set(drain_set_4k),
      .drain_done(drain_done_4k)
  );

  rga_lzc_hist_count #(
      .BLOCK_BEATS(BEATS_PER_CHUNK)
  ) count_1k (
      .clk(clk),
      .rst_n(rst_n),
      .beat_valid(beat_valid),
      .beat_data(beat.data),
      .beat_lanes(beat.lane_1k),
      .beat_index(beat.beat),
      .beat_last(beat.last),
      .drain_valid(drain_valid_1k),
      .drain_grant(drain_grant_1k),
      .drain_word(drain_word_1k),
      .drain_counts(drain_counts_1k),
      .drain_page(drain_page_1k),
      .drain_set(drain_set_1k),
      .drain_done(drain_done_1k)
  );

  // The 1 KB copy goes first because its bank is needed again after 128 beats
  logic ram_write;
  logic [RAM_ADDR_WIDTH-1:0] ram_write_addr;
  logic [RAM_WIDTH-1:0] ram_wdata;

  assign drain_grant_1k = drain_valid_1k;
  assign drain_grant_4k = drain_valid_4k && !drain_valid_1k;
  assign ram_write = drain_grant_1k || drain_grant_4k;
  assign ram_write_addr = drain_grant_1k ? ram_addr(
      drain_page_1k, drain_set_1k, drain_word_1k
  ) : ram_addr(
      drain_page_4k, drain_set_4k, drain_word_4k
  );
  assign ram_wdata = drain_grant_1k ? drain_counts_1k : drain_counts_4k;

  // Read port
  logic [RAM_ADDR_WIDTH-1:0] ram_read_addr;

  assign ram_read_addr = ram_addr(
      enc_lzc_hist_addr.page_select, enc_lzc_hist_addr.set, enc_lzc_hist_addr.word
  );

  rga_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(RAM_WIDTH)
  ) hist_ram (
      .clk(clk),
      .ram_read(enc_lzc_hist_read),
      .ram_read_addr(ram_read_addr),
      .ram_rdata(lzc_enc_hist_counts),
      .ram_write(ram_write),
      .ram_write_addr(ram_write_addr),
      .ram_wdata(ram_wdata)
  );

  // Closed histograms, one pulse each
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lzc_enc_hist_done_valid <= 1'b0;
      lzc_enc_hist_done <= '0;
    end else begin
      lzc_enc_hist_done_valid <= drain_done_1k || (drain_done_4k && drain_grant_4k);
      lzc_enc_hist_done <= drain_done_1k ?
      '{page_select: drain_page_1k, set: drain_set_1k}
      :
      '{page_select: drain_page_4k, set: drain_set_4k};
    end
  end

endmodule
