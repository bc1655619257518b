// Deflate symbol counters of one token stream. Two counter banks take turns:
// one counts the open block while the other is copied out four counters per
// grant and cleared behind the copy.
module rga_lzc_hist_count
  import rga_lzc_pkg::*;
#(
    parameter int unsigned BLOCK_BEATS = rga_pkg::LZC_BEATS_PER_PAGE,
    localparam int unsigned WORDS = HIST_WORDS,
    localparam int unsigned WORD_INDEX_WIDTH = HIST_WORD_WIDTH
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     beat_valid,
    input  logic              [ BEAT_DATA_WIDTH-1:0] beat_data,
    input  rga_pkg::lz_lane_t [           LANES-1:0] beat_lanes,
    input  beat_t                                    beat_index,
    input  logic                                     beat_last,
    output logic                                     drain_valid,
    input  logic                                     drain_grant,
    output logic              [WORD_INDEX_WIDTH-1:0] drain_word,
    output hist_counts_t                             drain_counts,
    output logic                                     drain_page,
    output logic              [  HIST_SET_WIDTH-1:0] drain_set,
    output logic                                     drain_done
);

  import rga_pkg::LANE_LITERAL;
  import rga_pkg::LANE_MATCH;

  localparam int unsigned BLOCK_BEAT_WIDTH = $clog2(BLOCK_BEATS);
  localparam int unsigned LANE_SUM_WIDTH = LANE_COUNT_WIDTH;

  typedef logic [HIST_SYMBOL_WIDTH-1:0] symbol_t;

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
  symbol_t [LANES-1:0] litlen_symbol;
  logic [LANES-1:0] litlen_used;
  symbol_t [LANES-1:0] dist_symbol;
  logic [LANES-1:0] dist_used;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      litlen_used[lane] = beat_valid && (beat_lanes[lane].kind == LANE_LITERAL
          || beat_lanes[lane].kind == LANE_MATCH);
      dist_used[lane] = beat_valid && beat_lanes[lane].kind == LANE_MATCH;
      litlen_symbol[lane] = (beat_lanes[lane].kind == LANE_MATCH) ?
          length_symbol(beat_lanes[lane].match_len) : symbol_t'(beat_data[8*lane+:8]);
      dist_symbol[lane] = symbol_t'(HIST_LITLEN_SYMBOLS) +
          symbol_t'(distance_symbol(beat_lanes[lane].match_dist));
    end
  end

  // Per-symbol increments
  logic [HIST_SYMBOLS-1:0][LANE_SUM_WIDTH-1:0] increment;

  always_comb begin
    for (int symbol = 0; symbol < HIST_SYMBOLS; symbol++) begin
      increment[symbol] = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        increment[symbol] = increment[symbol]
            + LANE_SUM_WIDTH'((litlen_used[lane] && litlen_symbol[lane] == symbol_t'(symbol))
            || (dist_used[lane] && dist_symbol[lane] == symbol_t'(symbol)));
      end
    end
  end

  // Block close and bank turn
  logic active_bank;
  logic block_close;
  logic page_select;
  logic [HIST_SET_WIDTH-1:0] block_set;

  assign block_close = beat_valid && (beat_index[BLOCK_BEAT_WIDTH-1:0] == BLOCK_BEAT_WIDTH'(BLOCK_BEATS - 1));
  assign block_set = (BLOCK_BEATS == rga_pkg::LZC_BEATS_PER_PAGE) ? '0
      : HIST_SET_WIDTH'(beat_index >> BLOCK_BEAT_WIDTH) + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_bank <= 1'b0;
      page_select <= 1'b0;
      drain_valid <= 1'b0;
      drain_word  <= '0;
      drain_page  <= 1'b0;
      drain_set   <= '0;
    end else begin
      if (block_close) begin
        active_bank <= !active_bank;
        drain_valid <= 1'b1;
        drain_word  <= '0;
        drain_page  <= page_select;
        drain_set   <= block_set;
      end else if (drain_grant) begin
        drain_word <= drain_word + 1'b1;
        if (drain_word == WORD_INDEX_WIDTH'(WORDS - 1)) begin
          drain_valid <= 1'b0;
        end
      end
      if (beat_valid && beat_last) begin
        page_select <= !page_select;
      end
    end
  end

  assign drain_done = drain_grant && (drain_word == WORD_INDEX_WIDTH'(WORDS - 1));

  // Counter banks; every counter is cleared by the copy before its bank counts again
  logic [1:0][HIST_SYMBOLS-1:0][HIST_COUNT_WIDTH-1:0] counter;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int bank = 0; bank < 2; bank++) begin
        counter[bank] <= '0;
      end
    end else begin
      for (int bank = 0; bank < 2; bank++) begin
        for (int symbol = 0; symbol < HIST_SYMBOLS; symbol++) begin
          if (bank == int'(active_bank) && beat_valid) begin
            counter[bank][symbol] <= counter[bank][symbol] + HIST_COUNT_WIDTH'(increment[symbol]);
          end else if (bank != int'(active_bank) && drain_grant
                       && (symbol >> 2) == int'(drain_word)) begin
            counter[bank][symbol] <= '0;
          end
        end
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < 4; slot++) begin
      logic [WORD_INDEX_WIDTH+1:0] symbol;
      symbol = {drain_word, 2'(slot)};
      drain_counts[slot] = (int'(symbol) < HIST_SYMBOLS) ? counter[!active_bank][symbol] : '0;
    end
  end

endmodule
