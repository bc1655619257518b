// Deflate code construction for one histogram set at a time. The read stage
// copies a closed set out of the compressor's histogram RAM, takes each
// symbol's Shannon length against the set's total and counts the lengths per
// level. The fill stage then walks the 15 levels once and decides how many
// symbols end at each level so the code is complete, and the rank stage
// gives every symbol the level of its rank in (Shannon length, symbol) order
// and adds up the coded size. The stages overlap on two buffer banks, so a
// set takes about 100 cycles.
module rga_enc_code
  import rga_lzc_pkg::*;
  import rga_enc_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic         lzc_code_done_valid,
    input  hist_done_t   lzc_code_done,
    output logic         code_lzc_hist_read,
    output hist_addr_t   code_lzc_hist_addr,
    input  hist_counts_t lzc_code_hist_counts,
    output logic         code_lzc_hist_release,
    output logic         code_top_lengths_valid,
    output code_word_t   code_top_lengths,
    output logic         code_top_sizes_valid,
    output code_sizes_t  code_top_sizes
);

  localparam int unsigned QUEUE_DEPTH = 2 * HIST_SETS;
  localparam int unsigned ALPHABETS = 2;
  localparam int unsigned LEVELS = CODE_MAX_BITS + 1;
  localparam int unsigned WORDS = HIST_WORDS;
  localparam int unsigned WORD_WIDTH = HIST_WORD_WIDTH;
  localparam int unsigned COUNTS = HIST_WORD_COUNTS;
  localparam int unsigned RANK_WIDTH = 9;
  localparam int unsigned SLOT_CALC_WIDTH = RANK_WIDTH + 2;
  localparam int unsigned TOTAL_WIDTH = HIST_COUNT_WIDTH + 1;
  localparam int unsigned BUFFER_BANKS = 2;
  localparam int unsigned STAGE_BUFFER_DEPTH = BUFFER_BANKS * WORDS;
  localparam int unsigned STAGE_BUFFER_ADDR_WIDTH = $clog2(STAGE_BUFFER_DEPTH);
  localparam int unsigned DIST_BASE = HIST_LITLEN_SYMBOLS;
  localparam int unsigned EOB_SYMBOL = 256;

  typedef logic [RANK_WIDTH-1:0] rank_t;
  typedef logic [HIST_SYMBOL_WIDTH-1:0] symbol_t;
  typedef logic [CODE_LEN_WIDTH-1:0] level_t;

  // Symbol as it sits in the buffer between the read and rank stages
  typedef struct packed {
    logic [HIST_COUNT_WIDTH-1:0] count;
    level_t shannon;
  } entry_t;

  typedef entry_t [COUNTS-1:0] entry_word_t;

  // Everything the fill and rank stages need about one alphabet
  typedef struct packed {
    rank_t [LEVELS-1:0] per_level;
    rank_t used;
    symbol_t first;
    symbol_t last;
  } alphabet_stats_t;

  typedef struct packed {
    logic page_select;
    logic [HIST_SET_WIDTH-1:0] set;
  } set_id_t;

  function automatic logic symbol_is_dist(input symbol_t symbol);
    return symbol >= symbol_t'(DIST_BASE);
  endfunction

  // Extra bits after a length or distance symbol
  function automatic logic [3:0] extra_bits(input symbol_t symbol);
    symbol_t offset;
    extra_bits = '0;
    if (symbol_is_dist(symbol)) begin
      offset = symbol - symbol_t'(DIST_BASE);
      if (offset >= symbol_t'(4)) begin
        extra_bits = 4'((offset >> 1) - 1'b1);
      end
    end else if (symbol >= symbol_t'(265) && symbol < symbol_t'(285)) begin
      extra_bits = 4'((symbol - symbol_t'(261)) >> 2);
    end
  endfunction

  // Set queue
  hist_done_t queue_head;
  logic queue_valid;
  logic queue_pop;
  logic queue_ready;
  logic [$clog2(QUEUE_DEPTH+1)-1:0] queue_count;

  rga_fifo #(
      .DEPTH (QUEUE_DEPTH),
      .data_t(hist_done_t)
  ) set_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (lzc_code_done_valid),
      .in_ready  (queue_ready),
      .in_data   (lzc_code_done),
      .out_valid (queue_valid),
      .out_ready (queue_pop),
      .out_data  (queue_head),
      .fifo_count(queue_count)
  );

  // Read stage
  typedef enum logic [1:0] {
    READ_IDLE,
    READ_PREP,
    READ_COPY,
    READ_HAND
  } read_state_e;

  read_state_e read_state_q;
  set_id_t read_set_q;
  hist_totals_t read_totals_q;
  logic [WORD_WIDTH-1:0] read_word_q;
  logic read_bank_q;
  logic [ALPHABETS-1:0][LEVELS-1:0][TOTAL_WIDTH-1:0] threshold_q;
  logic read_handover;
  logic rank_idle;

  assign queue_pop = (read_state_q == READ_IDLE) && queue_valid;
  assign code_lzc_hist_read = (read_state_q == READ_COPY);
  assign code_lzc_hist_addr = '{
          page_select: read_set_q.page_select,
          set: read_set_q.set,
          word: read_word_q
      };

  // Count at or above which a symbol fits in s bits: ceil(total / 2^s).
  // End-of-block adds one literal/length symbol to every set.
  always_ff @(posedge clk) begin
    if (read_state_q == READ_PREP) begin
      for (int level = 0; level < LEVELS; level++) begin
        threshold_q[0][level] <= TOTAL_WIDTH'((((TOTAL_WIDTH + CODE_MAX_BITS)'(read_totals_q.litlen)
            + 1'b1) + ((TOTAL_WIDTH + CODE_MAX_BITS)'(1) << level) - 1'b1) >> level);
        threshold_q[1][level] <= TOTAL_WIDTH'((((TOTAL_WIDTH + CODE_MAX_BITS)'(read_totals_q.distance))
            + ((TOTAL_WIDTH + CODE_MAX_BITS)'(1) << level) - 1'b1) >> level);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_state_q <= READ_IDLE;
      read_set_q   <= '0;
      read_word_q  <= '0;
      read_bank_q  <= 1'b0;
    end else begin
      unique case (read_state_q)
        READ_PREP: begin
          read_state_q <= READ_COPY;
        end
        READ_COPY: begin
          read_word_q <= read_word_q + 1'b1;
          if (read_word_q == WORD_WIDTH'(WORDS - 1)) begin
            read_state_q <= READ_HAND;
            read_word_q  <= '0;
          end
        end
        READ_HAND: begin
          if (read_handover) begin
            read_state_q <= READ_IDLE;
            read_bank_q  <= !read_bank_q;
          end
        end
        default: begin
          if (queue_pop) begin
            read_state_q <= READ_PREP;
            read_set_q   <= '{page_select: queue_head.page_select, set: queue_head.set};
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (queue_pop) begin
      read_totals_q <= queue_head.totals;
    end
  end

  // The RAM word arrives one cycle after the read
  logic copy_valid_r1;
  logic [WORD_WIDTH-1:0] copy_word_r1;
  entry_word_t copy_entries_r1;
  logic [COUNTS-1:0] copy_dist_r1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_valid_r1 <= 1'b0;
    end else begin
      copy_valid_r1 <= code_lzc_hist_read;
    end
  end

  always_ff @(posedge clk) begin
    if (code_lzc_hist_read) begin
      copy_word_r1 <= read_word_q;
    end
  end

  // Shannon length: one plus the number of levels whose threshold the count
  // is below. Thresholds fall with the level, so this is the first level met.
  always_comb begin
    symbol_t symbol;
    logic [HIST_COUNT_WIDTH-1:0] count;
    logic alphabet;
    for (int slot = 0; slot < COUNTS; slot++) begin
      symbol = {copy_word_r1, 2'(slot)};
      alphabet = symbol_is_dist(symbol);
      count = lzc_code_hist_counts[slot] + HIST_COUNT_WIDTH'(symbol == symbol_t'(EOB_SYMBOL));
      copy_dist_r1[slot] = alphabet;
      copy_entries_r1[slot].count = count;
      copy_entries_r1[slot].shannon = level_t'(1);
      for (int level = 1; level < CODE_MAX_BITS; level++) begin
        if (TOTAL_WIDTH'(count) < threshold_q[alphabet][level]) begin
          copy_entries_r1[slot].shannon = copy_entries_r1[slot].shannon + 1'b1;
        end
      end
      if (count == '0) begin
        copy_entries_r1[slot].shannon = '0;
      end
    end
  end

  logic copy_valid_r2;
  logic [WORD_WIDTH-1:0] copy_word_r2;
  entry_word_t copy_entries_r2;
  logic [COUNTS-1:0] copy_dist_r2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_valid_r2 <= 1'b0;
    end else begin
      copy_valid_r2 <= copy_valid_r1;
    end
  end

  always_ff @(posedge clk) begin
    if (copy_valid_r1) begin
      copy_word_r2    <= copy_word_r1;
      copy_entries_r2 <= copy_entries_r1;
      copy_dist_r2    <= copy_dist_r1;
    end
  end

  // Level counts of the set being read
  alphabet_stats_t [ALPHABETS-1:0] read_stats_q;
  alphabet_stats_t [ALPHABETS-1:0] read_stats_next;

  always_comb begin
    read_stats_next = read_stats_q;
    for (int slot = 0; slot < COUNTS; slot++) begin
      if (copy_valid_r2 && copy_entries_r2[slot].count != '0) begin
        read_stats_next[copy_dist_r2[slot]].per_level[copy_entries_r2[slot].shannon] =
            read_stats_next[copy_dist_r2[slot]].per_level[copy_entries_r2[slot].shannon] + 1'b1;
        if (read_stats_next[copy_dist_r2[slot]].used == '0) begin
          read_stats_next[copy_dist_r2[slot]].first = symbol_t'({copy_word_r2, 2'(slot)})
              - (copy_dist_r2[slot] ? symbol_t'(DIST_BASE) : '0);
        end
        read_stats_next[copy_dist_r2[slot]].last = symbol_t'({copy_word_r2, 2'(slot)})
            - (copy_dist_r2[slot] ? symbol_t'(DIST_BASE) : '0);
        read_stats_next[copy_dist_r2[slot]].used = read_stats_next[copy_dist_r2[slot]].used + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_stats_q <= '0;
    end else if (read_handover) begin
      read_stats_q <= '0;
    end else if (copy_valid_r2) begin
      read_stats_q <= read_stats_next;
    end
  end

  // The last word is written in the cycle the stage enters READ_HAND, so
  // the statistics are complete one cycle later
  logic read_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_done_q <= 1'b0;
    end else begin
      read_done_q <= copy_valid_r2 && (copy_word_r2 == WORD_WIDTH'(WORDS - 1));
    end
  end

  logic read_complete_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_complete_q <= 1'b0;
    end else if (read_handover) begin
      read_complete_q <= 1'b0;
    end else if (read_done_q) begin
      read_complete_q <= 1'b1;
    end
  end

  assign read_handover = (read_state_q == READ_HAND) && read_complete_q && rank_idle;

  // A page's histogram slot is free once its last set (the 4 KB set) is copied
  assign code_lzc_hist_release = read_handover && (read_set_q.set == '0);

  // Buffer between the read and rank stages, one bank per stage
  logic buffer_read;
  logic [STAGE_BUFFER_ADDR_WIDTH-1:0] buffer_read_addr;
  entry_word_t buffer_rdata;

  rga_ram_1r1w #(
      .DEPTH(STAGE_BUFFER_DEPTH),
      .WIDTH($bits(entry_word_t))
  ) buffer_ram (
      .clk(clk),
      .ram_read(buffer_read),
      .ram_read_addr(buffer_read_addr),
      .ram_rdata(buffer_rdata),
      .ram_write(copy_valid_r2),
      .ram_write_addr(STAGE_BUFFER_ADDR_WIDTH'(read_bank_q ? WORDS : 0) + STAGE_BUFFER_ADDR_WIDTH'(copy_word_r2)),
      .ram_wdata(copy_entries_r2)
  );

  // Fill and rank stages
  typedef enum logic [1:0] {
    RANK_IDLE,
    RANK_FILL,
    RANK_SCAN,
    RANK_FLUSH
  } rank_state_e;

  rank_state_e rank_state_q;
  set_id_t rank_set_q;
  logic rank_bank_q;
  alphabet_stats_t [ALPHABETS-1:0] rank_stats_q;
  level_t fill_level_q;
  logic [WORD_WIDTH-1:0] scan_word_q;

  logic scan_valid_k1;
  logic scan_valid_k2;
  logic scan_valid_k3;

  assign rank_idle = (rank_state_q == RANK_IDLE);

  // Fill: walking down from level 1 with `slots` open codes, a level takes
  // its own symbols and, when fewer symbols remain than the level below
  // could hold, enough of the next ones that every remaining code is used.
  rank_t [ALPHABETS-1:0] fill_cumulative_q;
  rank_t [ALPHABETS-1:0] fill_placed_q;
  logic [ALPHABETS-1:0][SLOT_CALC_WIDTH-1:0] fill_slots_q;
  rank_t [ALPHABETS-1:0][LEVELS-1:0] level_base_q;
  rank_t [ALPHABETS-1:0][LEVELS-1:0] level_end_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rank_state_q <= RANK_IDLE;
      rank_set_q   <= '0;
      rank_bank_q  <= 1'b0;
      fill_level_q <= '0;
      scan_word_q  <= '0;
    end else begin
      unique case (rank_state_q)
        RANK_FILL: begin
          fill_level_q <= fill_level_q + 1'b1;
          if (fill_level_q == level_t'(CODE_MAX_BITS)) begin
            rank_state_q <= RANK_SCAN;
          end
        end
        RANK_SCAN: begin
          scan_word_q <= scan_word_q + 1'b1;
          if (scan_word_q == WORD_WIDTH'(WORDS - 1)) begin
            rank_state_q <= RANK_FLUSH;
            scan_word_q  <= '0;
          end
        end
        // The next set may start once the stages that read the fill
        // results are empty, while the last products are still summed
        RANK_FLUSH: begin
          if (!scan_valid_k1 && !scan_valid_k2 && !scan_valid_k3) begin
            rank_state_q <= RANK_IDLE;
          end
        end
        default: begin
          if (read_handover) begin
            rank_state_q <= RANK_FILL;
            rank_set_q   <= read_set_q;
            rank_bank_q  <= read_bank_q;
            fill_level_q <= level_t'(1);
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (read_handover) begin
      rank_stats_q <= read_stats_q;
    end
  end

  always_ff @(posedge clk) begin
    if (read_handover) begin
      fill_cumulative_q <= '0;
      fill_placed_q     <= '0;
      for (int alphabet = 0; alphabet < ALPHABETS; alphabet++) begin
        fill_slots_q[alphabet] <= SLOT_CALC_WIDTH'(2);
      end
    end else if (rank_state_q == RANK_FILL) begin
      for (int alphabet = 0; alphabet < ALPHABETS; alphabet++) begin
        logic [SLOT_CALC_WIDTH-1:0] cumulative;
        logic [SLOT_CALC_WIDTH-1:0] required;
        logic [SLOT_CALC_WIDTH-1:0] remaining;
        logic [SLOT_CALC_WIDTH-1:0] needed;
        logic [SLOT_CALC_WIDTH-1:0] take;
        cumulative = SLOT_CALC_WIDTH'(fill_cumulative_q[alphabet])
            + SLOT_CALC_WIDTH'(rank_stats_q[alphabet].per_level[fill_level_q]);
        required = cumulative - SLOT_CALC_WIDTH'(fill_placed_q[alphabet]);
        remaining = SLOT_CALC_WIDTH'(rank_stats_q[alphabet].used)
            - SLOT_CALC_WIDTH'(fill_placed_q[alphabet]);
        needed = (fill_slots_q[alphabet] << 1) - remaining;
        take = ($signed(needed) > $signed(required)) ? needed : required;
        fill_cumulative_q[alphabet] <= rank_t'(cumulative);
        fill_placed_q[alphabet] <= fill_placed_q[alphabet] + rank_t'(take);
        fill_slots_q[alphabet] <= (fill_slots_q[alphabet] - take) << 1;
        level_base_q[alphabet][fill_level_q] <= fill_cumulative_q[alphabet];
        level_end_q[alphabet][fill_level_q] <= fill_placed_q[alphabet] + rank_t'(take);
      end
    end
  end

  // Scan: the buffer word arrives one cycle after the read
  logic [WORD_WIDTH-1:0] scan_word_k1;

  assign buffer_read = (rank_state_q == RANK_SCAN);
  assign buffer_read_addr = STAGE_BUFFER_ADDR_WIDTH'(rank_bank_q ? WORDS : 0)
      + STAGE_BUFFER_ADDR_WIDTH'(scan_word_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_valid_k1 <= 1'b0;
    end else begin
      scan_valid_k1 <= buffer_read;
    end
  end

  always_ff @(posedge clk) begin
    if (buffer_read) begin
      scan_word_k1 <= scan_word_q;
    end
  end

  // Symbols of the word and how many earlier symbols of the same word share
  // their alphabet and level
  typedef struct packed {
    logic used;
    logic alphabet;
    level_t shannon;
    logic [HIST_COUNT_WIDTH-1:0] count;
    symbol_t symbol;
    logic [1:0] ahead;
  } scan_slot_t;

  scan_slot_t [COUNTS-1:0] slot_k1;

  always_comb begin
    for (int slot = 0; slot < COUNTS; slot++) begin
      slot_k1[slot].symbol = {scan_word_k1, 2'(slot)};
      slot_k1[slot].alphabet = symbol_is_dist(slot_k1[slot].symbol);
      slot_k1[slot].used = (buffer_rdata[slot].count != '0);
      slot_k1[slot].shannon = buffer_rdata[slot].shannon;
      slot_k1[slot].count = buffer_rdata[slot].count;
      slot_k1[slot].ahead = '0;
      for (int earlier = 0; earlier < slot; earlier++) begin
        if (buffer_rdata[earlier].count != '0 && symbol_is_dist(
                {scan_word_k1, 2'(earlier)}
            ) == slot_k1[slot].alphabet &&
                buffer_rdata[earlier].shannon == slot_k1[slot].shannon) begin
          slot_k1[slot].ahead = slot_k1[slot].ahead + 1'b1;
        end
      end
    end
  end

  logic scan_last_k2;
  scan_slot_t [COUNTS-1:0] slot_k2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_valid_k2 <= 1'b0;
      scan_last_k2  <= 1'b0;
    end else begin
      scan_valid_k2 <= scan_valid_k1;
      scan_last_k2  <= scan_valid_k1 && (scan_word_k1 == WORD_WIDTH'(WORDS - 1));
    end
  end

  always_ff @(posedge clk) begin
    if (scan_valid_k1) begin
      slot_k2 <= slot_k1;
    end
  end

  // Rank: first rank of the level, plus the symbols of the level in earlier
  // words and earlier in this word
  rank_t [ALPHABETS-1:0][LEVELS-1:0] seen_q;
  rank_t [COUNTS-1:0] rank_k2;

  always_comb begin
    for (int slot = 0; slot < COUNTS; slot++) begin
      rank_k2[slot] = level_base_q[slot_k2[slot].alphabet][slot_k2[slot].shannon]
          + seen_q[slot_k2[slot].alphabet][slot_k2[slot].shannon] + rank_t'(slot_k2[slot].ahead);
    end
  end

  always_ff @(posedge clk) begin
    if (read_handover) begin
      seen_q <= '0;
    end else if (scan_valid_k2) begin
      for (int alphabet = 0; alphabet < ALPHABETS; alphabet++) begin
        for (int level = 0; level < LEVELS; level++) begin
          logic [2:0] hits;
          hits = '0;
          for (int slot = 0; slot < COUNTS; slot++) begin
            hits = hits + 3'(slot_k2[slot].used && slot_k2[slot].alphabet == 1'(alphabet)
                && slot_k2[slot].shannon == level_t'(level));
          end
          seen_q[alphabet][level] <= seen_q[alphabet][level] + rank_t'(hits);
        end
      end
    end
  end

  logic scan_last_k3;
  scan_slot_t [COUNTS-1:0] slot_k3;
  rank_t [COUNTS-1:0] rank_k3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_valid_k3 <= 1'b0;
      scan_last_k3  <= 1'b0;
    end else begin
      scan_valid_k3 <= scan_valid_k2;
      scan_last_k3  <= scan_last_k2;
    end
  end

  always_ff @(posedge clk) begin
    if (scan_valid_k2) begin
      slot_k3 <= slot_k2;
      rank_k3 <= rank_k2;
    end
  end

  // Length: the first level whose end lies past the rank
  level_t [COUNTS-1:0] length_k3;

  always_comb begin
    symbol_t local_symbol;
    logic alphabet;
    for (int slot = 0; slot < COUNTS; slot++) begin
      alphabet = slot_k3[slot].alphabet;
      local_symbol = slot_k3[slot].symbol - (alphabet ? symbol_t'(DIST_BASE) : '0);
      length_k3[slot] = level_t'(1);
      for (int level = 1; level < CODE_MAX_BITS; level++) begin
        if (level_end_q[alphabet][level] <= rank_k3[slot]) begin
          length_k3[slot] = length_k3[slot] + 1'b1;
        end
      end
      if (!slot_k3[slot].used) begin
        length_k3[slot] = '0;
      end

      // Fewer than two used symbols: a lone used symbol gets one bit and
      // no other symbol gets a code, which zlib accepts for distances
      if (rank_stats_q[alphabet].used < rank_t'(2)) begin
        length_k3[slot] = level_t'((rank_stats_q[alphabet].used != '0) &&
                                   (local_symbol == rank_stats_q[alphabet].first));
      end

      // Past the end of the distance alphabet
      if (slot_k3[slot].symbol >= symbol_t'(HIST_SYMBOLS)) begin
        length_k3[slot] = '0;
      end
    end
  end

  // Lengths out, and each symbol's coded bits
  localparam int unsigned COST_WIDTH = CODE_LEN_WIDTH + 1;
  localparam int unsigned PRODUCT_WIDTH = HIST_COUNT_WIDTH + COST_WIDTH;

  set_id_t tail_set_q;
  logic scan_valid_k4;
  logic scan_last_k4;
  scan_slot_t [COUNTS-1:0] slot_k4;
  level_t [COUNTS-1:0] length_k4;

  // End of each alphabet's nonzero lengths, which sets HLIT and HDIST
  symbol_t [ALPHABETS-1:0] alphabet_end_k3;

  // An alphabet with no used symbol still sends one zero length
  always_comb begin
    for (int alphabet = 0; alphabet < ALPHABETS; alphabet++) begin
      if (rank_stats_q[alphabet].used == '0) begin
        alphabet_end_k3[alphabet] = symbol_t'(1);
      end else begin
        alphabet_end_k3[alphabet] = rank_stats_q[alphabet].last + 1'b1;
      end
      if (alphabet == 1) begin
        alphabet_end_k3[alphabet] = alphabet_end_k3[alphabet] + symbol_t'(DIST_BASE);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_valid_k4 <= 1'b0;
      scan_last_k4  <= 1'b0;
    end else begin
      scan_valid_k4 <= scan_valid_k3;
      scan_last_k4  <= scan_last_k3;
    end
  end

  always_ff @(posedge clk) begin
    if (scan_valid_k3) begin
      slot_k4 <= slot_k3;
      length_k4 <= length_k3;
      tail_set_q <= rank_set_q;
      code_top_lengths.page_select <= rank_set_q.page_select;
      code_top_lengths.set <= rank_set_q.set;
      code_top_lengths.word <= WORD_WIDTH'(slot_k3[0].symbol >> 2);
      code_top_lengths.lengths <= length_k3;
      code_top_lengths.litlen_end <= alphabet_end_k3[0];
      code_top_lengths.dist_end <= alphabet_end_k3[1];
    end
  end

  assign code_top_lengths_valid = scan_valid_k4;

  logic [COUNTS-1:0][COST_WIDTH-1:0] cost_k4;

  always_comb begin
    for (int slot = 0; slot < COUNTS; slot++) begin
      cost_k4[slot] = (length_k4[slot] == '0) ? '0
          : COST_WIDTH'(length_k4[slot]) + COST_WIDTH'(extra_bits(slot_k4[slot].symbol));
    end
  end

  logic scan_valid_k5;
  logic scan_last_k5;
  logic [COUNTS-1:0][PRODUCT_WIDTH-1:0] bits_k5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_valid_k5 <= 1'b0;
      scan_last_k5  <= 1'b0;
    end else begin
      scan_valid_k5 <= scan_valid_k4;
      scan_last_k5  <= scan_last_k4;
    end
  end

  always_ff @(posedge clk) begin
    if (scan_valid_k4) begin
      for (int slot = 0; slot < COUNTS; slot++) begin
        bits_k5[slot] <= PRODUCT_WIDTH'(slot_k4[slot].count) * PRODUCT_WIDTH'(cost_k4[slot]);
      end
    end
  end

  // Body size of the set
  logic [CODE_BITS_WIDTH-1:0] body_bits_q;
  logic [CODE_BITS_WIDTH-1:0] body_bits_next;

  always_comb begin
    body_bits_next = body_bits_q;
    for (int slot = 0; slot < COUNTS; slot++) begin
      body_bits_next = body_bits_next + CODE_BITS_WIDTH'(bits_k5[slot]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      body_bits_q <= '0;
      code_top_sizes_valid <= 1'b0;
    end else begin
      code_top_sizes_valid <= scan_last_k5;
      if (scan_last_k5) begin
        body_bits_q <= '0;
      end else if (scan_valid_k5) begin
        body_bits_q <= body_bits_next;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (scan_last_k5) begin
      code_top_sizes.page_select <= tail_set_q.page_select;
      code_top_sizes.set <= tail_set_q.set;
      code_top_sizes.body_bits <= body_bits_next;
    end
  end

endmodule
