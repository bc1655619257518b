// Deflate symbol coder: one buffered beat of tokens into one bit item per
// cycle. Each lane looks up its literal or length code in its own copy of the
// literal/length table, and matches take their distance code from a small
// table in flops. The tables are double-buffered: the loader copies the next
// chunk's stored codes into the idle bank while the current chunk is coded.
module rga_enc_dcode
  import rga_pkg::*;
  import rga_lzc_pkg::*;
  import rga_enc_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    // Table loads
    input  logic                                      top_dcode_load_valid,
    output logic                                      top_dcode_load_ready,
    input  deflate_load_t                             top_dcode_load,
    output logic                                      dcode_top_load_done,
    output logic                                      dcode_huff_code_read,
    output code_addr_t                                dcode_huff_code_addr,
    input  code_entries_t                             huff_dcode_code,
    // Beats of the serializer scan
    input  logic                                      scan_dcode_valid,
    input  logic                                      scan_dcode_bank,
    input  byte_flags_t                               scan_dcode_flags,
    input  logic          [LZC_BYTES_PER_CYCLE*8-1:0] scan_dcode_data,
    input  lz_lane_t      [   rga_enc_pkg::LANES-1:0] scan_dcode_lanes,
    // Bit items
    output logic                                      dcode_pack_valid,
    output deflate_item_t                             dcode_pack_item
);

  localparam int unsigned BEAT_LANES = rga_enc_pkg::LANES;
  localparam int unsigned WORDS = HIST_WORDS;
  localparam int unsigned WORD_WIDTH = HIST_WORD_WIDTH;
  localparam int unsigned TABLE_DEPTH = 2 * (2 ** WORD_WIDTH);
  localparam int unsigned DIST_CODES = HIST_DIST_SYMBOLS;
  localparam int unsigned DIST_FIRST_WORD = HIST_DIST_BASE_WORD;
  localparam int unsigned EOB_WORD = 256 / HIST_WORD_COUNTS;
  localparam int unsigned LANE_ITEM_BITS = 48;
  localparam int unsigned ITEM_LANE_COUNT_WIDTH = 6;
  localparam int unsigned PAIR_ITEM_BITS = 2 * LANE_ITEM_BITS;
  localparam int unsigned PAIR_COUNT_WIDTH = 7;
  localparam int unsigned PAIRS = BEAT_LANES / 2;

  typedef logic [HIST_SYMBOL_WIDTH-1:0] symbol_t;

  // Length code 257 to 285 of a match length 4 to 258, and its extra bits
  function automatic void length_code(input logic [MATCH_LEN_WIDTH-1:0] length,
                                      output symbol_t symbol, output logic [4:0] extra,
                                      output logic [2:0] extra_bits);
    logic [7:0] excess;
    logic [2:0] top;
    excess = 8'(length - MATCH_LEN_WIDTH'(3));
    top = '0;
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      if (excess[bit_index]) begin
        top = 3'(bit_index);
      end
    end
    extra_bits = '0;
    if (length == MATCH_LEN_WIDTH'(MATCH_MAX)) begin
      symbol = symbol_t'(285);
      extra = '0;
      extra_bits = '0;
    end else if (excess < 8'd8) begin
      symbol = symbol_t'(257) + symbol_t'(excess);
      extra = '0;
      extra_bits = '0;
    end else begin
      extra_bits = top - 3'd2;
      symbol = symbol_t'(257) + (symbol_t'(3'(top - 3'd1)) << 2) +
          symbol_t'(2'(excess >> extra_bits));
      extra = 5'(excess & ((8'd1 << extra_bits) - 8'd1));
    end
  endfunction

  // Distance code 0 to 23 of a distance 1 to 4095, and its extra bits
  function automatic void dist_code(input logic [MATCH_DIST_WIDTH-1:0] distance,
                                    output logic [4:0] symbol, output logic [9:0] extra,
                                    output logic [3:0] extra_bits);
    logic [MATCH_DIST_WIDTH-1:0] excess;
    logic [3:0] top;
    excess = distance - 1'b1;
    top = '0;
    for (int bit_index = 0; bit_index < MATCH_DIST_WIDTH; bit_index++) begin
      if (excess[bit_index]) begin
        top = 4'(bit_index);
      end
    end
    if (excess < MATCH_DIST_WIDTH'(4)) begin
      symbol = 5'(excess);
      extra = '0;
      extra_bits = '0;
    end else begin
      extra_bits = top - 4'd1;
      symbol = 5'({top, 1'b0}) + 5'((excess >> extra_bits) & MATCH_DIST_WIDTH'(1));
      extra = 10'(excess & ((MATCH_DIST_WIDTH'(1) << extra_bits) - 1'b1));
    end
  endfunction

  // Table loader
  logic load_active_q;
  logic [WORD_WIDTH-1:0] load_word_q;
  deflate_load_t load_q;
  logic load_valid_l1;
  logic load_last_l1;
  logic [WORD_WIDTH-1:0] load_word_l1;

  assign top_dcode_load_ready = !load_active_q && !load_valid_l1;
  assign dcode_huff_code_read = load_active_q;
  assign dcode_huff_code_addr = '{ring: load_q.ring, set: load_q.set, word: load_word_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_active_q <= 1'b0;
      load_word_q   <= '0;
      load_valid_l1 <= 1'b0;
      load_last_l1  <= 1'b0;
    end else begin
      load_valid_l1 <= load_active_q;
      load_last_l1  <= load_active_q && (load_word_q == WORD_WIDTH'(WORDS - 1));
      if (top_dcode_load_valid && top_dcode_load_ready) begin
        load_active_q <= 1'b1;
        load_word_q   <= '0;
      end else if (load_active_q) begin
        load_word_q <= load_word_q + 1'b1;
        if (load_word_q == WORD_WIDTH'(WORDS - 1)) begin
          load_active_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (top_dcode_load_valid && top_dcode_load_ready) begin
      load_q <= top_dcode_load;
    end
    if (load_active_q) begin
      load_word_l1 <= load_word_q;
    end
  end

  assign dcode_top_load_done = load_last_l1;

  // Distance codes and the end-of-block code of both banks
  code_entry_t [1:0][DIST_CODES-1:0] dist_table_q;
  code_entry_t [1:0] eob_q;

  always_ff @(posedge clk) begin
    if (load_valid_l1) begin
      for (int lane = 0; lane < HIST_WORD_COUNTS; lane++) begin
        int dist_index;
        dist_index = int'(load_word_l1) * HIST_WORD_COUNTS + lane - HIST_LITLEN_SYMBOLS;
        if ((dist_index >= 0) && (dist_index < DIST_CODES)) begin
          dist_table_q[load_q.bank][dist_index] <= huff_dcode_code[lane];
        end
      end
      if (load_word_l1 == WORD_WIDTH'(EOB_WORD)) begin
        eob_q[load_q.bank] <= huff_dcode_code[0];
      end
    end
  end

  // Lane lookups, one table copy per lane
  symbol_t [BEAT_LANES-1:0] symbol_c0;
  logic [BEAT_LANES-1:0][4:0] length_extra_c0;
  logic [BEAT_LANES-1:0][2:0] length_extra_bits_c0;
  logic [BEAT_LANES-1:0][4:0] dist_symbol_c0;
  logic [BEAT_LANES-1:0][9:0] dist_extra_c0;
  logic [BEAT_LANES-1:0][3:0] dist_extra_bits_c0;
  code_entries_t [BEAT_LANES-1:0] table_rdata;

  always_comb begin
    for (int lane = 0; lane < BEAT_LANES; lane++) begin
      symbol_t match_symbol;
      length_code(scan_dcode_lanes[lane].match_len, match_symbol, length_extra_c0[lane],
                  length_extra_bits_c0[lane]);
      dist_code(scan_dcode_lanes[lane].match_dist, dist_symbol_c0[lane], dist_extra_c0[lane],
                dist_extra_bits_c0[lane]);
      symbol_c0[lane] = (scan_dcode_lanes[lane].kind == LANE_MATCH) ? match_symbol :
          symbol_t'(scan_dcode_data[8*lane+:8]);
    end
  end

  for (genvar lane = 0; lane < BEAT_LANES; lane++) begin : g_lane_table
    rga_ram_1r1w #(
        .DEPTH(TABLE_DEPTH),
        .WIDTH($bits(code_entries_t))
    ) table_ram (
        .clk           (clk),
        .ram_read      (scan_dcode_valid),
        .ram_read_addr ({scan_dcode_bank, WORD_WIDTH'(symbol_c0[lane] >> 2)}),
        .ram_rdata     (table_rdata[lane]),
        .ram_write     (load_valid_l1 && (load_word_l1 <= WORD_WIDTH'(DIST_FIRST_WORD))),
        .ram_write_addr({load_q.bank, load_word_l1}),
        .ram_wdata     (huff_dcode_code)
    );
  end

  logic valid_c1;
  logic bank_c1;
  byte_flags_t flags_c1;
  lane_kind_e [BEAT_LANES-1:0] kind_c1;
  logic [BEAT_LANES-1:0][1:0] entry_c1;
  logic [BEAT_LANES-1:0][4:0] length_extra_c1;
  logic [BEAT_LANES-1:0][2:0] length_extra_bits_c1;
  logic [BEAT_LANES-1:0][4:0] dist_symbol_c1;
  logic [BEAT_LANES-1:0][9:0] dist_extra_c1;
  logic [BEAT_LANES-1:0][3:0] dist_extra_bits_c1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c1 <= 1'b0;
    end else begin
      valid_c1 <= scan_dcode_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (scan_dcode_valid) begin
      bank_c1  <= scan_dcode_bank;
      flags_c1 <= scan_dcode_flags;
      for (int lane = 0; lane < BEAT_LANES; lane++) begin
        kind_c1[lane]  <= scan_dcode_lanes[lane].kind;
        entry_c1[lane] <= symbol_c0[lane][1:0];
      end
      length_extra_c1 <= length_extra_c0;
      length_extra_bits_c1 <= length_extra_bits_c0;
      dist_symbol_c1 <= dist_symbol_c0;
      dist_extra_c1 <= dist_extra_c0;
      dist_extra_bits_c1 <= dist_extra_bits_c0;
    end
  end

  // Lane bits: a literal code, or length code, length extra bits, distance
  // code and distance extra bits
  logic [BEAT_LANES-1:0][LANE_ITEM_BITS-1:0] lane_bits_c1;
  logic [BEAT_LANES-1:0][ITEM_LANE_COUNT_WIDTH-1:0] lane_count_c1;

  always_comb begin
    for (int lane = 0; lane < BEAT_LANES; lane++) begin
      code_entry_t code;
      code_entry_t dist_entry;
      logic [ITEM_LANE_COUNT_WIDTH-1:0] offset;
      offset = '0;
      code = table_rdata[lane][entry_c1[lane]];
      dist_entry = dist_table_q[bank_c1][dist_symbol_c1[lane]];
      lane_bits_c1[lane] = '0;
      lane_count_c1[lane] = '0;
      if (kind_c1[lane] == LANE_LITERAL) begin
        lane_bits_c1[lane]  = LANE_ITEM_BITS'(code.code);
        lane_count_c1[lane] = ITEM_LANE_COUNT_WIDTH'(code.length);
      end else if (kind_c1[lane] == LANE_MATCH) begin
        offset = ITEM_LANE_COUNT_WIDTH'(code.length);
        lane_bits_c1[lane] = LANE_ITEM_BITS'(code.code) |
            (LANE_ITEM_BITS'(length_extra_c1[lane]) << offset);
        offset = offset + ITEM_LANE_COUNT_WIDTH'(length_extra_bits_c1[lane]);
        lane_bits_c1[lane] = lane_bits_c1[lane] | (LANE_ITEM_BITS'(dist_entry.code) << offset);
        offset = offset + ITEM_LANE_COUNT_WIDTH'(dist_entry.length);
        lane_bits_c1[lane] = lane_bits_c1[lane] | (LANE_ITEM_BITS'(dist_extra_c1[lane]) << offset);
        lane_count_c1[lane] = offset + ITEM_LANE_COUNT_WIDTH'(dist_extra_bits_c1[lane]);
      end
    end
  end

  logic valid_c2;
  logic bank_c2;
  byte_flags_t flags_c2;
  logic [BEAT_LANES-1:0][LANE_ITEM_BITS-1:0] lane_bits_c2;
  logic [BEAT_LANES-1:0][ITEM_LANE_COUNT_WIDTH-1:0] lane_count_c2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c2 <= 1'b0;
    end else begin
      valid_c2 <= valid_c1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_c1) begin
      bank_c2 <= bank_c1;
      flags_c2 <= flags_c1;
      lane_bits_c2 <= lane_bits_c1;
      lane_count_c2 <= lane_count_c1;
    end
  end

  // Lanes joined in pairs
  logic [PAIRS-1:0][  PAIR_ITEM_BITS-1:0] pair_bits_c2;
  logic [PAIRS-1:0][PAIR_COUNT_WIDTH-1:0] pair_count_c2;

  always_comb begin
    for (int pair = 0; pair < PAIRS; pair++) begin
      pair_bits_c2[pair] = PAIR_ITEM_BITS'(lane_bits_c2[2*pair]) |
          (PAIR_ITEM_BITS'(lane_bits_c2[2*pair+1]) << lane_count_c2[2*pair]);
      pair_count_c2[pair] = PAIR_COUNT_WIDTH'(lane_count_c2[2*pair]) +
          PAIR_COUNT_WIDTH'(lane_count_c2[2*pair+1]);
    end
  end

  logic valid_c3;
  byte_flags_t flags_c3;
  code_entry_t eob_c3;
  logic [PAIRS-1:0][PAIR_ITEM_BITS-1:0] pair_bits_c3;
  logic [PAIRS-1:0][PAIR_COUNT_WIDTH-1:0] pair_count_c3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c3 <= 1'b0;
    end else begin
      valid_c3 <= valid_c2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_c2) begin
      flags_c3 <= flags_c2;
      eob_c3 <= eob_q[bank_c2];
      pair_bits_c3 <= pair_bits_c2;
      pair_count_c3 <= pair_count_c2;
    end
  end

  // The beat's item, with the end-of-block code after the last beat of a chunk
  deflate_item_t item_c3;

  always_comb begin
    logic [DEFLATE_ITEM_COUNT_WIDTH-1:0] offset;
    offset = '0;
    item_c3.bits = '0;
    for (int pair = 0; pair < PAIRS; pair++) begin
      item_c3.bits = item_c3.bits | (DEFLATE_ITEM_BITS'(pair_bits_c3[pair]) << offset);
      offset = offset + DEFLATE_ITEM_COUNT_WIDTH'(pair_count_c3[pair]);
    end
    if (flags_c3.chunk_last) begin
      item_c3.bits = item_c3.bits | (DEFLATE_ITEM_BITS'(eob_c3.code) << offset);
      offset = offset + DEFLATE_ITEM_COUNT_WIDTH'(eob_c3.length);
    end
    item_c3.count = offset;
    item_c3.flags = flags_c3;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dcode_pack_valid <= 1'b0;
    end else begin
      dcode_pack_valid <= valid_c3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_c3) begin
      dcode_pack_item <= item_c3;
    end
  end

endmodule
