// Deflate symbol counters of one token stream, kept in RAM. Every lane counts
// its literal or length symbol in its own counter RAM, and the first and
// second match of a beat count their distance symbols in two more, so each
// RAM sees one read-modify-write per cycle. Two banks of RAMs take turns: one
// counts the open block while the other is summed over its lanes, copied
// out four counts per word and cleared behind the copy.
module rga_lzc_hist_count
  import rga_lzc_pkg::*;
#(
    parameter int unsigned BLOCK_BEATS = rga_pkg::LZC_BEATS_PER_PAGE,
    localparam int unsigned WORD_INDEX_WIDTH = HIST_WORD_WIDTH
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     beat_valid,
    input  logic              [ BEAT_DATA_WIDTH-1:0] beat_data,
    input  rga_pkg::lz_lane_t [           LANES-1:0] beat_lanes,
    input  beat_t                                    beat_index,
    input  logic                                     beat_last,
    output logic                                     count_cleared,
    output logic                                     count_room,
    output logic                                     drain_valid,
    output logic                                     drain_page,
    input  logic                                     drain_grant,
    output logic                                     copy_valid,
    output logic              [WORD_INDEX_WIDTH-1:0] copy_word,
    output hist_counts_t                             copy_counts,
    output logic                                     copy_page,
    output logic              [  HIST_SET_WIDTH-1:0] copy_set,
    output hist_totals_t                             copy_totals,
    output logic                                     copy_done
);

  import rga_pkg::LANE_LITERAL;
  import rga_pkg::LANE_MATCH;

  localparam int unsigned BLOCK_BEAT_WIDTH = $clog2(BLOCK_BEATS);
  localparam int unsigned BLOCK_COUNT_WIDTH = BLOCK_BEAT_WIDTH + 1;
  localparam int unsigned BANKS = 2;
  localparam int unsigned DIST_SLOTS = EVENTS_PER_BEAT;
  localparam int unsigned LITLEN_WORDS = HIST_DIST_BASE_WORD + 1;
  localparam int unsigned DIST_WORDS = HIST_WORDS - HIST_DIST_BASE_WORD;
  localparam int unsigned LITLEN_ADDR_WIDTH = $clog2(LITLEN_WORDS);
  localparam int unsigned DIST_ADDR_WIDTH = $clog2(DIST_WORDS);
  localparam int unsigned LANE_FIELD_WIDTH = HIST_LANE_COUNT_WIDTH;
  localparam int unsigned LANE_WORD_WIDTH = HIST_WORD_COUNTS * LANE_FIELD_WIDTH;
  localparam int unsigned SLOT_WIDTH = $clog2(HIST_WORD_COUNTS);

  // Beats that may still reach the counters after count_room falls: the
  // compressor's skid buffer, its read in flight and our input register.
  localparam int unsigned ROOM_MARGIN = 8;

  typedef logic [HIST_SYMBOL_WIDTH-1:0] symbol_t;
  typedef logic [HIST_WORD_COUNTS-1:0][LANE_FIELD_WIDTH-1:0] lane_word_t;

  typedef struct packed {
    logic valid;
    logic [LITLEN_ADDR_WIDTH-1:0] word;
    logic [SLOT_WIDTH-1:0] slot;
  } litlen_hit_t;

  typedef struct packed {
    logic valid;
    logic [DIST_ADDR_WIDTH-1:0] word;
    logic [SLOT_WIDTH-1:0] slot;
  } dist_hit_t;

  // Length code 257 to 285 of a match length 3 to 258
  function automatic symbol_t length_symbol(input len_t len);
    logic [7:0] value;
    logic [1:0] mantissa;
    logic [2:0] extra;
    value = 8'(len - 3);
    extra = '0;
    for (int bit_index = 3; bit_index < 8; bit_index++) begin
      if (value[bit_index]) begin
        extra = 3'(bit_index - 2);
      end
    end
    mantissa = 2'(value >> extra);
    if (len == len_t'(rga_pkg::MATCH_MAX)) begin
      length_symbol = symbol_t'(285);
    end else if (value < 8'd8) begin
      length_symbol = symbol_t'(257) + symbol_t'(value);
    end else begin
      length_symbol = symbol_t'(261) + symbol_t'({extra, 2'b00}) + symbol_t'(mantissa);
    end
  endfunction

  // Distance code 0 to 23 of a distance 1 to 4095
  function automatic logic [4:0] distance_symbol(input dist_t distance);
    logic [11:0] value;
    logic mantissa;
    logic [3:0] extra;
    value = distance - 1'b1;
    extra = '0;
    for (int bit_index = 2; bit_index < 12; bit_index++) begin
      if (value[bit_index]) begin
        extra = 4'(bit_index - 1);
      end
    end
    mantissa = 1'(value >> extra);
    if (value < 12'd4) begin
      distance_symbol = 5'(value);
    end else begin
      distance_symbol = 5'({extra, 1'b0}) + 5'd2 + 5'(mantissa);
    end
  endfunction

  // Symbols of the beat
  litlen_hit_t [LANES-1:0] litlen_hit;
  dist_hit_t [DIST_SLOTS-1:0] dist_hit;

  always_comb begin
    logic [LANE_INDEX_WIDTH:0] matches_seen;
    symbol_t symbol;
    symbol_t global_symbol;
    matches_seen = '0;
    dist_hit = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      symbol = (beat_lanes[lane].kind == LANE_MATCH) ? length_symbol(beat_lanes[lane].match_len) :
          symbol_t'(beat_data[8*lane+:8]);
      litlen_hit[lane].valid = beat_valid && (beat_lanes[lane].kind == LANE_LITERAL
          || beat_lanes[lane].kind == LANE_MATCH);
      litlen_hit[lane].word = LITLEN_ADDR_WIDTH'(symbol >> SLOT_WIDTH);
      litlen_hit[lane].slot = SLOT_WIDTH'(symbol);
      global_symbol = symbol_t'(HIST_LITLEN_SYMBOLS) +
          symbol_t'(distance_symbol(beat_lanes[lane].match_dist));
      if (beat_valid && beat_lanes[lane].kind == LANE_MATCH) begin
        for (int slot = 0; slot < DIST_SLOTS; slot++) begin
          if (matches_seen == (LANE_INDEX_WIDTH + 1)'(slot)) begin
            dist_hit[slot].valid = 1'b1;
            dist_hit[slot].word = DIST_ADDR_WIDTH'((global_symbol >> SLOT_WIDTH)
                - symbol_t'(HIST_DIST_BASE_WORD));
            dist_hit[slot].slot = SLOT_WIDTH'(global_symbol);
          end
        end
        matches_seen = matches_seen + 1'b1;
      end
    end
  end

  // Block position and bank turn
  logic [BLOCK_COUNT_WIDTH-1:0] block_count_q;
  logic block_close;
  logic [HIST_SET_WIDTH-1:0] block_set;
  logic active_bank_q;
  logic page_select_q;
  logic [BANKS-1:0] bank_clean_q;
  logic counting_q;

  assign block_close = beat_valid
      && (beat_index[BLOCK_BEAT_WIDTH-1:0] == BLOCK_BEAT_WIDTH'(BLOCK_BEATS - 1));
  assign block_set = (BLOCK_BEATS == rga_pkg::LZC_BEATS_PER_PAGE) ? '0
      : HIST_SET_WIDTH'(beat_index >> BLOCK_BEAT_WIDTH) + 1'b1;

  assign count_cleared = counting_q;

  // The last few beats of a block are held back until the other bank is clean
  assign count_room = counting_q && ((block_count_q
      < BLOCK_COUNT_WIDTH'(BLOCK_BEATS - ROOM_MARGIN)) || bank_clean_q[!active_bank_q]);

  // Counting pipeline: symbols registered, RAM read, then increment and write
  logic count_bank_c1;
  litlen_hit_t [LANES-1:0] litlen_hit_c1;
  dist_hit_t [DIST_SLOTS-1:0] dist_hit_c1;
  logic close_c1;
  logic [HIST_SET_WIDTH-1:0] close_set_c1;
  logic close_page_c1;
  logic count_bank_c2;
  litlen_hit_t [LANES-1:0] litlen_hit_c2;
  dist_hit_t [DIST_SLOTS-1:0] dist_hit_c2;
  logic close_c2;
  logic [HIST_SET_WIDTH-1:0] close_set_c2;
  logic close_page_c2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      litlen_hit_c1 <= '0;
      dist_hit_c1   <= '0;
      close_c1      <= 1'b0;
      litlen_hit_c2 <= '0;
      dist_hit_c2   <= '0;
      close_c2      <= 1'b0;
    end else begin
      litlen_hit_c1 <= litlen_hit;
      dist_hit_c1   <= dist_hit;
      close_c1      <= block_close;
      litlen_hit_c2 <= litlen_hit_c1;
      dist_hit_c2   <= dist_hit_c1;
      close_c2      <= close_c1;
    end
  end

  always_ff @(posedge clk) begin
    count_bank_c1 <= active_bank_q;
    count_bank_c2 <= count_bank_c1;
    if (block_close) begin
      close_set_c1  <= block_set;
      close_page_c1 <= page_select_q;
    end
    if (close_c1) begin
      close_set_c2  <= close_set_c1;
      close_page_c2 <= close_page_c1;
    end
  end

  // Symbol totals of the open block, taken with its close
  hist_totals_t totals_q;
  hist_totals_t totals_next;
  hist_totals_t drain_totals_q;

  always_comb begin
    totals_next = totals_q;
    for (int lane = 0; lane < LANES; lane++) begin
      totals_next.litlen = totals_next.litlen + HIST_COUNT_WIDTH'(litlen_hit_c2[lane].valid);
    end
    for (int slot = 0; slot < DIST_SLOTS; slot++) begin
      totals_next.distance = totals_next.distance + HIST_COUNT_WIDTH'(dist_hit_c2[slot].valid);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      totals_q <= '0;
    end else begin
      totals_q <= close_c2 ? '0 : totals_next;
    end
  end

  always_ff @(posedge clk) begin
    if (close_c2) begin
      drain_totals_q <= totals_next;
    end
  end

  // Drain of a closed bank, or the clearing sweep of both banks after reset
  typedef enum logic [1:0] {
    DRAIN_IDLE,
    DRAIN_INIT,
    DRAIN_COPY
  } drain_state_e;

  drain_state_e drain_state_q;
  logic drain_bank_q;
  logic [HIST_SET_WIDTH-1:0] drain_set_q;
  logic [WORD_INDEX_WIDTH-1:0] drain_word_q;
  logic drain_last;
  logic drain_read;
  logic clear_valid_d1;
  logic clear_copy_d1;
  logic clear_all_d1;
  logic [WORD_INDEX_WIDTH-1:0] clear_word_d1;

  assign drain_last = (drain_word_q == WORD_INDEX_WIDTH'(HIST_WORDS - 1));
  assign drain_read = (drain_state_q == DRAIN_INIT) || (drain_state_q == DRAIN_COPY && drain_grant);
  assign drain_valid = (drain_state_q == DRAIN_COPY);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_state_q <= DRAIN_INIT;
      drain_bank_q  <= 1'b0;
      drain_word_q  <= '0;
      drain_page    <= 1'b0;
      drain_set_q   <= '0;
      bank_clean_q  <= '0;
      active_bank_q <= 1'b0;
      counting_q    <= 1'b0;
      block_count_q <= '0;
      page_select_q <= 1'b0;
    end else begin
      unique case (drain_state_q)
        DRAIN_INIT: begin
          drain_word_q <= drain_word_q + 1'b1;
          if (drain_last) begin
            drain_state_q <= DRAIN_IDLE;
            drain_word_q  <= '0;
          end
        end
        DRAIN_COPY: begin
          if (drain_grant) begin
            drain_word_q <= drain_word_q + 1'b1;
            if (drain_last) begin
              drain_state_q <= DRAIN_IDLE;
              drain_word_q  <= '0;
            end
          end
        end
        default: begin
          if (close_c2) begin
            drain_state_q <= DRAIN_COPY;
            drain_bank_q  <= count_bank_c2;
            drain_page    <= close_page_c2;
            drain_set_q   <= close_set_c2;
          end
        end
      endcase

      // A bank is clean once the clear one cycle behind the last read lands
      if (clear_valid_d1 && clear_word_d1 == WORD_INDEX_WIDTH'(HIST_WORDS - 1)) begin
        if (clear_all_d1) begin
          bank_clean_q <= '1;
          counting_q   <= 1'b1;
        end else begin
          bank_clean_q[drain_bank_q] <= 1'b1;
        end
      end

      if (beat_valid) begin
        block_count_q <= block_close ? '0 : block_count_q + 1'b1;
        if (block_count_q == '0) begin
          bank_clean_q[active_bank_q] <= 1'b0;
        end
      end
      if (block_close) begin
        active_bank_q <= !active_bank_q;
      end
      if (beat_valid && beat_last) begin
        page_select_q <= !page_select_q;
      end
    end
  end

  // Counter RAMs
  logic [BANKS-1:0][LANES-1:0][LANE_WORD_WIDTH-1:0] litlen_rdata;
  logic [BANKS-1:0][DIST_SLOTS-1:0][LANE_WORD_WIDTH-1:0] dist_rdata;
  lane_word_t [LANES-1:0] litlen_next_c2;
  lane_word_t [DIST_SLOTS-1:0] dist_next_c2;
  lane_word_t [LANES-1:0] litlen_forward_q;
  lane_word_t [DIST_SLOTS-1:0] dist_forward_q;
  litlen_hit_t [LANES-1:0] litlen_written_q;
  dist_hit_t [DIST_SLOTS-1:0] dist_written_q;
  logic written_bank_q;

  // The RAM returns the old word when its address was written in the cycle
  // of the read, so the counter written one cycle earlier is forwarded.
  always_comb begin
    lane_word_t current;
    for (int lane = 0; lane < LANES; lane++) begin
      current = litlen_rdata[count_bank_c2][lane];
      if (litlen_written_q[lane].valid && written_bank_q == count_bank_c2
          && litlen_written_q[lane].word == litlen_hit_c2[lane].word) begin
        current = litlen_forward_q[lane];
      end
      litlen_next_c2[lane] = current;
      litlen_next_c2[lane][litlen_hit_c2[lane].slot] = current[litlen_hit_c2[lane].slot] + 1'b1;
    end
    for (int slot = 0; slot < DIST_SLOTS; slot++) begin
      current = dist_rdata[count_bank_c2][slot];
      if (dist_written_q[slot].valid && written_bank_q == count_bank_c2
          && dist_written_q[slot].word == dist_hit_c2[slot].word) begin
        current = dist_forward_q[slot];
      end
      dist_next_c2[slot] = current;
      dist_next_c2[slot][dist_hit_c2[slot].slot] = current[dist_hit_c2[slot].slot] + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      litlen_written_q <= '0;
      dist_written_q   <= '0;
    end else begin
      litlen_written_q <= litlen_hit_c2;
      dist_written_q   <= dist_hit_c2;
    end
  end

  always_ff @(posedge clk) begin
    written_bank_q   <= count_bank_c2;
    litlen_forward_q <= litlen_next_c2;
    dist_forward_q   <= dist_next_c2;
  end

  // Clear one cycle behind the drain read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_valid_d1 <= 1'b0;
      clear_copy_d1  <= 1'b0;
      clear_all_d1   <= 1'b0;
    end else begin
      clear_valid_d1 <= drain_read;
      clear_copy_d1  <= drain_read && (drain_state_q == DRAIN_COPY);
      clear_all_d1   <= (drain_state_q == DRAIN_INIT);
    end
  end

  always_ff @(posedge clk) begin
    if (drain_read) begin
      clear_word_d1 <= drain_word_q;
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic drain_here;
    logic clear_here;

    assign drain_here = drain_read && (drain_state_q == DRAIN_INIT || drain_bank_q == 1'(bank));
    assign clear_here = clear_valid_d1 && (clear_all_d1 || drain_bank_q == 1'(bank));

    for (genvar lane = 0; lane < LANES; lane++) begin : g_litlen
      logic count_read;
      logic count_write;
      logic ram_read;
      logic ram_write;
      logic [LITLEN_ADDR_WIDTH-1:0] ram_read_addr;
      logic [LITLEN_ADDR_WIDTH-1:0] ram_write_addr;

      assign count_read = litlen_hit_c1[lane].valid && count_bank_c1 == 1'(bank);
      assign count_write = litlen_hit_c2[lane].valid && count_bank_c2 == 1'(bank);
      assign ram_read = count_read
          || (drain_here && drain_word_q < WORD_INDEX_WIDTH'(LITLEN_WORDS));
      assign ram_write = count_write
          || (clear_here && clear_word_d1 < WORD_INDEX_WIDTH'(LITLEN_WORDS));
      assign ram_read_addr = count_read ? litlen_hit_c1[lane].word
          : LITLEN_ADDR_WIDTH'(drain_word_q);
      assign ram_write_addr = count_write ? litlen_hit_c2[lane].word
          : LITLEN_ADDR_WIDTH'(clear_word_d1);

      rga_ram_1r1w #(
          .DEPTH(LITLEN_WORDS),
          .WIDTH(LANE_WORD_WIDTH)
      ) litlen_ram (
          .clk(clk),
          .ram_read(ram_read),
          .ram_read_addr(ram_read_addr),
          .ram_rdata(litlen_rdata[bank][lane]),
          .ram_write(ram_write),
          .ram_write_addr(ram_write_addr),
          .ram_wdata(count_write ? litlen_next_c2[lane] : '0)
      );
    end

    for (genvar slot = 0; slot < DIST_SLOTS; slot++) begin : g_dist
      logic count_read;
      logic count_write;
      logic ram_read;
      logic ram_write;
      logic [DIST_ADDR_WIDTH-1:0] ram_read_addr;
      logic [DIST_ADDR_WIDTH-1:0] ram_write_addr;

      assign count_read = dist_hit_c1[slot].valid && count_bank_c1 == 1'(bank);
      assign count_write = dist_hit_c2[slot].valid && count_bank_c2 == 1'(bank);
      assign ram_read = count_read
          || (drain_here && drain_word_q >= WORD_INDEX_WIDTH'(HIST_DIST_BASE_WORD));
      assign ram_write = count_write
          || (clear_here && clear_word_d1 >= WORD_INDEX_WIDTH'(HIST_DIST_BASE_WORD));
      assign ram_read_addr = count_read ? dist_hit_c1[slot].word
          : DIST_ADDR_WIDTH'(drain_word_q - WORD_INDEX_WIDTH'(HIST_DIST_BASE_WORD));
      assign ram_write_addr = count_write ? dist_hit_c2[slot].word
          : DIST_ADDR_WIDTH'(clear_word_d1 - WORD_INDEX_WIDTH'(HIST_DIST_BASE_WORD));

      rga_ram_1r1w #(
          .DEPTH(DIST_WORDS),
          .WIDTH(LANE_WORD_WIDTH)
      ) dist_ram (
          .clk(clk),
          .ram_read(ram_read),
          .ram_read_addr(ram_read_addr),
          .ram_rdata(dist_rdata[bank][slot]),
          .ram_write(ram_write),
          .ram_write_addr(ram_write_addr),
          .ram_wdata(count_write ? dist_next_c2[slot] : '0)
      );
    end
  end

  // Sum over the lanes, registered, one word per grant
  lane_word_t [LANES-1:0] drain_litlen_d1;
  lane_word_t [DIST_SLOTS-1:0] drain_dist_d1;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      drain_litlen_d1[lane] = (clear_word_d1 < WORD_INDEX_WIDTH'(LITLEN_WORDS)) ?
          litlen_rdata[drain_bank_q][lane] : '0;
    end
    for (int slot = 0; slot < DIST_SLOTS; slot++) begin
      drain_dist_d1[slot] = (clear_word_d1 >= WORD_INDEX_WIDTH'(HIST_DIST_BASE_WORD)) ?
          dist_rdata[drain_bank_q][slot] : '0;
    end
  end

  hist_counts_t drain_sum_d1;

  always_comb begin
    for (int field = 0; field < HIST_WORD_COUNTS; field++) begin
      drain_sum_d1[field] = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        drain_sum_d1[field] = drain_sum_d1[field] + HIST_COUNT_WIDTH'(drain_litlen_d1[lane][field]);
      end
      for (int slot = 0; slot < DIST_SLOTS; slot++) begin
        drain_sum_d1[field] = drain_sum_d1[field] + HIST_COUNT_WIDTH'(drain_dist_d1[slot][field]);
      end
    end
  end

  // The copy two cycles behind the grant carries the summed word
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_valid <= 1'b0;
      copy_done  <= 1'b0;
    end else begin
      copy_valid <= clear_copy_d1;
      copy_done  <= clear_copy_d1 && (clear_word_d1 == WORD_INDEX_WIDTH'(HIST_WORDS - 1));
    end
  end

  always_ff @(posedge clk) begin
    if (clear_copy_d1) begin
      copy_counts <= drain_sum_d1;
      copy_word   <= clear_word_d1;
      copy_page   <= drain_page;
      copy_set    <= drain_set_q;
      copy_totals <= drain_totals_q;
    end
  end

endmodule
