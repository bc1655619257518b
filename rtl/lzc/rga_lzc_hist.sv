// Deflate histograms of the final token streams, for the encoder. The 4 KB
// stream is counted per page and the 1 KB stream per chunk. Each closed
// histogram is summed into a RAM that holds two pages and announced, and a
// page's slot is written again only after the encoder has released it.
module rga_lzc_hist
  import rga_lzc_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              beat_valid,
    input  rga_pkg::lz_beat_t beat,
    output logic              hist_room,
    output logic              hist_cleared,
    input  logic              enc_lzc_hist_read,
    input  hist_addr_t        enc_lzc_hist_addr,
    output hist_counts_t      lzc_enc_hist_counts,
    output logic              lzc_enc_hist_done_valid,
    output hist_done_t        lzc_enc_hist_done,
    input  logic              enc_lzc_hist_release
);

  localparam int unsigned WORD_INDEX_WIDTH = HIST_WORD_WIDTH;
  localparam int unsigned SET_WORDS = 80;
  localparam int unsigned PAGE_WORDS = HIST_SETS * SET_WORDS;
  localparam int unsigned PAGE_SLOTS = 2;
  localparam int unsigned RAM_DEPTH = PAGE_SLOTS * PAGE_WORDS;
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

  logic cleared_4k;
  logic cleared_1k;
  logic room_4k;
  logic drain_valid_4k;
  logic drain_page_4k;
  logic drain_grant_4k;
  logic copy_valid_4k;
  logic [WORD_INDEX_WIDTH-1:0] copy_word_4k;
  hist_counts_t copy_counts_4k;
  logic copy_page_4k;
  logic [HIST_SET_WIDTH-1:0] copy_set_4k;
  hist_totals_t copy_totals_4k;
  logic copy_done_4k;
  logic room_1k;
  logic drain_valid_1k;
  logic drain_page_1k;
  logic drain_grant_1k;
  logic copy_valid_1k;
  logic [WORD_INDEX_WIDTH-1:0] copy_word_1k;
  hist_counts_t copy_counts_1k;
  logic copy_page_1k;
  logic [HIST_SET_WIDTH-1:0] copy_set_1k;
  hist_totals_t copy_totals_1k;
  logic copy_done_1k;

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
      .count_cleared(cleared_4k),
      .count_room(room_4k),
      .drain_valid(drain_valid_4k),
      .drain_page(drain_page_4k),
      .drain_grant(drain_grant_4k),
      .copy_valid(copy_valid_4k),
      .copy_word(copy_word_4k),
      .copy_counts(copy_counts_4k),
      .copy_page(copy_page_4k),
      .copy_set(copy_set_4k),
      .copy_totals(copy_totals_4k),
      .copy_done(copy_done_4k)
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
      .count_cleared(cleared_1k),
      .count_room(room_1k),
      .drain_valid(drain_valid_1k),
      .drain_page(drain_page_1k),
      .drain_grant(drain_grant_1k),
      .copy_valid(copy_valid_1k),
      .copy_word(copy_word_1k),
      .copy_counts(copy_counts_1k),
      .copy_page(copy_page_1k),
      .copy_set(copy_set_1k),
      .copy_totals(copy_totals_1k),
      .copy_done(copy_done_1k)
  );

  assign hist_room = room_4k && room_1k;
  assign hist_cleared = cleared_4k && cleared_1k;

  // Page slots held by the encoder, from the copy of a page's last set (the
  // 4 KB set) to its release. Slots are released in page order.
  logic [PAGE_SLOTS-1:0] slot_held_q;
  logic release_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_held_q    <= '0;
      release_slot_q <= 1'b0;
    end else begin
      if (copy_done_4k) begin
        slot_held_q[copy_page_4k] <= 1'b1;
      end
      if (enc_lzc_hist_release) begin
        slot_held_q[release_slot_q] <= 1'b0;
        release_slot_q <= !release_slot_q;
      end
    end
  end

  // The 1 KB copy goes first because its bank is needed again after 128 beats
  assign drain_grant_1k = drain_valid_1k && !slot_held_q[drain_page_1k];
  assign drain_grant_4k = drain_valid_4k && !slot_held_q[drain_page_4k] && !drain_grant_1k;

  logic ram_write;
  logic [RAM_ADDR_WIDTH-1:0] ram_write_addr;
  logic [RAM_WIDTH-1:0] ram_wdata;

  assign ram_write = copy_valid_1k || copy_valid_4k;
  assign ram_write_addr = copy_valid_1k ? ram_addr(
      copy_page_1k, copy_set_1k, copy_word_1k
  ) : ram_addr(
      copy_page_4k, copy_set_4k, copy_word_4k
  );
  assign ram_wdata = copy_valid_1k ? copy_counts_1k : copy_counts_4k;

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
      lzc_enc_hist_done_valid <= copy_done_1k || copy_done_4k;
      lzc_enc_hist_done <= copy_done_1k ?
      '{page_select: copy_page_1k, set: copy_set_1k, totals: copy_totals_1k}
      :
      '{page_select: copy_page_4k, set: copy_set_4k, totals: copy_totals_4k};
    end
  end

endmodule
