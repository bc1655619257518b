// Deflate header size of one histogram set. As the code lengths arrive, four
// per cycle, we follow the runs of equal lengths in lit[0:HLIT] and
// dist[0:HDIST] and count the code-length symbols each closed run takes. A
// short step sequence then builds the code-length code from those counts,
// adds up the header bits and joins them with the body size of the same set.
module rga_enc_head
  import rga_pkg::*;
  import rga_lzc_pkg::*;
  import rga_enc_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              code_head_lengths_valid,
    input  code_word_t        code_head_lengths,
    input  logic              code_head_sizes_valid,
    input  code_sizes_t       code_head_sizes,
    output logic              head_top_valid,
    output deflate_set_size_t head_top_size,
    output logic              head_write_cl_valid,
    output cl_code_t          head_write_cl
);

  localparam int unsigned WORDS = HIST_WORDS;
  localparam int unsigned WORD_WIDTH = HIST_WORD_WIDTH;
  localparam int unsigned COUNTS = HIST_WORD_COUNTS;
  localparam int unsigned RUN_WIDTH = HIST_SYMBOL_WIDTH;
  localparam int unsigned CL_LEVELS = 7;
  localparam int unsigned CL_PLAIN = 16;
  localparam int unsigned CL_REPEAT = 16;
  localparam int unsigned CL_ZEROS_SHORT = 17;
  localparam int unsigned CL_ZEROS_LONG = 18;
  localparam int unsigned CL_COUNT_WIDTH = 9;
  localparam int unsigned CL_BUMPED_WIDTH = 11;
  localparam int unsigned CL_RANK_WIDTH = 5;
  localparam int unsigned CL_FILL_WIDTH = 8;
  localparam int unsigned CLOSE_SLOTS = COUNTS + 1;
  localparam int unsigned FIXED_HEAD_BITS = 17;
  localparam int unsigned ZEROS_LONG_MIN = 11;
  localparam int unsigned ZEROS_LONG_MAX = 138;
  localparam int unsigned ZEROS_SHORT_MIN = 3;
  localparam int unsigned REPEAT_MIN = 3;
  localparam int unsigned REPEAT_MAX = 6;
  localparam int unsigned SIXTH_MULTIPLIER = 683;
  localparam int unsigned SIXTH_SHIFT = 12;
  localparam int unsigned JOIN_DEPTH = 4;
  localparam int unsigned STREAM_BITS_WIDTH = CODE_BITS_WIDTH + 1;

  typedef logic [HIST_SYMBOL_WIDTH-1:0] symbol_t;
  typedef logic [RUN_WIDTH-1:0] run_t;
  typedef logic [CL_COUNT_WIDTH-1:0] cl_count_t;
  typedef logic [CODE_LEN_WIDTH-1:0] length_t;
  typedef logic [2:0] cl_length_t;
  typedef logic signed [CL_FILL_WIDTH-1:0] fill_t;

  typedef struct packed {
    logic page_select;
    logic [HIST_SET_WIDTH-1:0] set;
  } set_id_t;

  typedef struct packed {
    set_id_t id;
    logic [HEAD_BITS_WIDTH-1:0] bits;
  } head_bits_t;

  // One closed run of equal lengths
  typedef struct packed {
    logic valid;
    length_t value;
    run_t length;
  } run_close_t;

  // Runs of the word: a lane outside lit[0:HLIT] and dist[0:HDIST] is
  // skipped, so a run may continue across the alphabet boundary
  logic valid_p1;
  logic first_p1;
  logic last_p1;
  logic [WORD_WIDTH-1:0] word_p1;
  logic run_open_q;
  length_t run_value_q;
  run_t run_start_q;
  run_t run_index_q;
  logic run_open;
  length_t run_value;
  run_t run_start;
  run_t run_index;
  run_close_t [CLOSE_SLOTS-1:0] close_p1;

  assign valid_p1 = code_head_lengths_valid;
  assign word_p1  = code_head_lengths.word;
  assign first_p1 = (word_p1 == '0);
  assign last_p1  = (word_p1 == WORD_WIDTH'(WORDS - 1));

  always_comb begin
    run_open  = !first_p1 && run_open_q;
    run_value = run_value_q;
    run_start = run_start_q;
    run_index = first_p1 ? '0 : run_index_q;
    close_p1  = '0;
    for (int lane = 0; lane < COUNTS; lane++) begin
      symbol_t symbol;
      length_t value;
      logic active;
      symbol = {word_p1, 2'(lane)};
      value = code_head_lengths.lengths[lane];
      active = (symbol < code_head_lengths.litlen_end) ||
          ((symbol >= symbol_t'(HIST_LITLEN_SYMBOLS)) && (symbol < code_head_lengths.dist_end));
      if (active) begin
        if (!run_open || (value != run_value)) begin
          close_p1[lane].valid  = run_open;
          close_p1[lane].value  = run_value;
          close_p1[lane].length = run_index - run_start;
          run_open              = 1'b1;
          run_value             = value;
          run_start             = run_index;
        end
        run_index = run_index + 1'b1;
      end
    end
    close_p1[COUNTS].valid  = last_p1 && run_open;
    close_p1[COUNTS].value  = run_value;
    close_p1[COUNTS].length = run_index - run_start;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_open_q <= 1'b0;
    end else if (valid_p1) begin
      run_open_q <= run_open;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_p1) begin
      run_value_q <= run_value;
      run_start_q <= run_start;
      run_index_q <= run_index;
    end
  end

  logic valid_p2;
  logic last_p2;
  run_close_t [CLOSE_SLOTS-1:0] close_p2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p2 <= 1'b0;
      last_p2  <= 1'b0;
    end else begin
      valid_p2 <= valid_p1;
      last_p2  <= valid_p1 && last_p1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_p1) begin
      close_p2 <= close_p1;
    end
  end

  // Code-length symbols of each closed run. A zero run takes 18s of at most
  // 138, then one 17 for a rest of 3 to 10 or plain zeros. A run of a nonzero
  // length takes one plain length and 16s of at most six repeats.
  typedef struct packed {
    length_t value;
    logic [1:0] plain;
    logic [5:0] repeats;
    logic zeros_short;
    logic [1:0] zeros_long;
  } run_add_t;

  run_add_t [CLOSE_SLOTS-1:0] run_add_p2;

  always_comb begin
    for (int slot = 0; slot < CLOSE_SLOTS; slot++) begin
      run_t length;
      run_t tail;
      run_t rest;
      run_t sixths;
      run_t remainder;
      logic [RUN_WIDTH+SIXTH_SHIFT-1:0] product;
      length = close_p2[slot].length;
      run_add_p2[slot] = '0;
      run_add_p2[slot].value = close_p2[slot].value;
      tail = '0;
      rest = length - 1'b1;
      product = (RUN_WIDTH + SIXTH_SHIFT)'(rest) * (RUN_WIDTH + SIXTH_SHIFT)'(SIXTH_MULTIPLIER);
      sixths = run_t'(product >> SIXTH_SHIFT);
      remainder = rest - run_t'(sixths * run_t'(REPEAT_MAX));
      if (!close_p2[slot].valid) begin
        run_add_p2[slot] = '0;
      end else if (close_p2[slot].value == '0) begin
        if (length < run_t'(ZEROS_LONG_MIN)) begin
          tail = length;
        end else if (length <= run_t'(ZEROS_LONG_MAX)) begin
          run_add_p2[slot].zeros_long = 2'd1;
        end else if (length < run_t'(ZEROS_LONG_MAX + ZEROS_LONG_MIN)) begin
          run_add_p2[slot].zeros_long = 2'd1;
          tail = length - run_t'(ZEROS_LONG_MAX);
        end else if (length <= run_t'(2 * ZEROS_LONG_MAX)) begin
          run_add_p2[slot].zeros_long = 2'd2;
        end else if (length < run_t'(2 * ZEROS_LONG_MAX + ZEROS_LONG_MIN)) begin
          run_add_p2[slot].zeros_long = 2'd2;
          tail = length - run_t'(2 * ZEROS_LONG_MAX);
        end else begin
          run_add_p2[slot].zeros_long = 2'd3;
        end
        if (tail >= run_t'(ZEROS_SHORT_MIN)) begin
          run_add_p2[slot].zeros_short = 1'b1;
        end else begin
          run_add_p2[slot].plain = 2'(tail);
        end
      end else begin
        run_add_p2[slot].repeats = 6'(sixths) + 6'(remainder >= run_t'(REPEAT_MIN));
        run_add_p2[slot].plain   = (remainder >= run_t'(REPEAT_MIN)) ? 2'd1 : 2'(remainder + 1'b1);
      end
    end
  end

  logic valid_p3;
  logic last_p3;
  run_add_t [CLOSE_SLOTS-1:0] run_add_p3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p3 <= 1'b0;
      last_p3  <= 1'b0;
    end else begin
      valid_p3 <= valid_p2;
      last_p3  <= last_p2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_p2) begin
      run_add_p3 <= run_add_p2;
    end
  end

  // The five runs summed per code-length symbol
  logic [CL_SYMBOLS-1:0][CL_COUNT_WIDTH-1:0] add_p3;

  always_comb begin
    add_p3 = '0;
    for (int slot = 0; slot < CLOSE_SLOTS; slot++) begin
      for (int symbol = 0; symbol < CL_PLAIN; symbol++) begin
        if (run_add_p3[slot].value == length_t'(symbol)) begin
          add_p3[symbol] = add_p3[symbol] + cl_count_t'(run_add_p3[slot].plain);
        end
      end
      add_p3[CL_REPEAT] = add_p3[CL_REPEAT] + cl_count_t'(run_add_p3[slot].repeats);
      add_p3[CL_ZEROS_SHORT] = add_p3[CL_ZEROS_SHORT] + cl_count_t'(run_add_p3[slot].zeros_short);
      add_p3[CL_ZEROS_LONG] = add_p3[CL_ZEROS_LONG] + cl_count_t'(run_add_p3[slot].zeros_long);
    end
  end

  logic valid_p4;
  logic last_p4;
  logic [CL_SYMBOLS-1:0][CL_COUNT_WIDTH-1:0] add_p4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p4 <= 1'b0;
      last_p4  <= 1'b0;
    end else begin
      valid_p4 <= valid_p3;
      last_p4  <= last_p3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_p3) begin
      add_p4 <= add_p3;
    end
  end

  // Code-length symbol counts of the set
  logic [CL_SYMBOLS-1:0][CL_COUNT_WIDTH-1:0] tally_q;
  logic [CL_SYMBOLS-1:0][CL_COUNT_WIDTH-1:0] tally_next;

  always_comb begin
    for (int symbol = 0; symbol < CL_SYMBOLS; symbol++) begin
      tally_next[symbol] = tally_q[symbol] + add_p4[symbol];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tally_q <= '0;
    end else if (valid_p4) begin
      tally_q <= last_p4 ? '0 : tally_next;
    end
  end

  // Code-length code, one step per cycle
  typedef enum logic [3:0] {
    CL_IDLE,
    CL_TOTAL,
    CL_BUMP,
    CL_BUMP_TOTAL,
    CL_THRESHOLD,
    CL_SHANNON,
    CL_LEVEL,
    CL_FILL,
    CL_RANK,
    CL_LENGTH,
    CL_PRODUCT,
    CL_BITS,
    CL_PUSH
  } cl_state_e;

  cl_state_e cl_state_q;
  logic [2:0] cl_level_q;
  set_id_t cl_id_q;
  set_id_t set_id_p1;
  set_id_t set_id_p2;
  set_id_t set_id_p3;
  set_id_t set_id_p4;
  logic [CL_SYMBOLS-1:0][CL_COUNT_WIDTH-1:0] cl_count_q;
  cl_count_t cl_total_q;
  logic [CL_SYMBOLS-1:0][CL_BUMPED_WIDTH-1:0] cl_bumped_q;
  logic [CL_BUMPED_WIDTH-1:0] cl_bumped_total_q;
  logic [CL_LEVELS-1:0][CL_BUMPED_WIDTH-1:0] cl_threshold_q;
  logic [CL_SYMBOLS-1:0] cl_used_q;
  logic [CL_RANK_WIDTH-1:0] cl_used_count_q;
  logic [CL_SYMBOLS-1:0][2:0] cl_shannon_q;
  logic [CL_LEVELS:0][CL_RANK_WIDTH-1:0] cl_level_count_q;
  fill_t cl_slots_q;
  fill_t cl_placed_q;
  fill_t cl_cumulative_q;
  logic [CL_LEVELS:0][CL_RANK_WIDTH-1:0] cl_filled_q;
  logic [CL_SYMBOLS-1:0][CL_RANK_WIDTH-1:0] cl_rank_q;
  cl_length_t [CL_SYMBOLS-1:0] cl_lengths_q;
  logic [HEAD_BITS_WIDTH-1:0] cl_product_q;
  logic [4:0] cl_hclen_q;
  logic [HEAD_BITS_WIDTH-1:0] cl_bits_q;
  logic head_push_ready;

  // The set id follows the pipeline to the tally
  assign set_id_p1 = '{page_select: code_head_lengths.page_select, set: code_head_lengths.set};

  always_ff @(posedge clk) begin
    if (valid_p1) begin
      set_id_p2 <= set_id_p1;
    end
    if (valid_p2) begin
      set_id_p3 <= set_id_p2;
    end
    if (valid_p3) begin
      set_id_p4 <= set_id_p3;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cl_state_q <= CL_IDLE;
      cl_level_q <= '0;
    end else begin
      unique case (cl_state_q)
        CL_IDLE: begin
          if (valid_p4 && last_p4) begin
            cl_state_q <= CL_TOTAL;
          end
        end
        CL_TOTAL:      cl_state_q <= CL_BUMP;
        CL_BUMP:       cl_state_q <= CL_BUMP_TOTAL;
        CL_BUMP_TOTAL: cl_state_q <= CL_THRESHOLD;
        CL_THRESHOLD:  cl_state_q <= CL_SHANNON;
        CL_SHANNON:    cl_state_q <= CL_LEVEL;
        CL_LEVEL: begin
          cl_state_q <= CL_FILL;
          cl_level_q <= 3'd1;
        end
        CL_FILL: begin
          cl_level_q <= cl_level_q + 1'b1;
          if (cl_level_q == 3'(CL_LEVELS)) begin
            cl_state_q <= CL_RANK;
          end
        end
        CL_RANK:       cl_state_q <= CL_LENGTH;
        CL_LENGTH:     cl_state_q <= CL_PRODUCT;
        CL_PRODUCT:    cl_state_q <= CL_BITS;
        CL_BITS:       cl_state_q <= CL_PUSH;
        CL_PUSH: begin
          if (head_push_ready) begin
            cl_state_q <= CL_IDLE;
          end
        end
        default:       cl_state_q <= CL_IDLE;
      endcase
    end
  end

  // Counts, totals and Shannon lengths. Every used count is raised by
  // total / 64 + 1 first, which keeps the Shannon lengths within 7 bits.
  always_ff @(posedge clk) begin
    if ((cl_state_q == CL_IDLE) && valid_p4 && last_p4) begin
      cl_count_q <= tally_next;
      cl_id_q    <= set_id_p4;
    end
    if (cl_state_q == CL_TOTAL) begin
      cl_count_t sum;
      sum = '0;
      for (int symbol = 0; symbol < CL_SYMBOLS; symbol++) begin
        sum = sum + cl_count_q[symbol];
      end
      cl_total_q <= sum;
    end
    if (cl_state_q == CL_BUMP) begin
      for (int symbol = 0; symbol < CL_SYMBOLS; symbol++) begin
        cl_used_q[symbol] <= (cl_count_q[symbol] != '0);
        cl_bumped_q[symbol] <= (cl_count_q[symbol] == '0) ? '0 :
            CL_BUMPED_WIDTH'(cl_count_q[symbol]) + CL_BUMPED_WIDTH'(cl_total_q >> 6) + 1'b1;
      end
    end
    if (cl_state_q == CL_BUMP_TOTAL) begin
      logic [CL_BUMPED_WIDTH-1:0] sum;
      logic [  CL_RANK_WIDTH-1:0] used;
      sum  = '0;
      used = '0;
      for (int symbol = 0; symbol < CL_SYMBOLS; symbol++) begin
        sum  = sum + cl_bumped_q[symbol];
        used = used + CL_RANK_WIDTH'(cl_used_q[symbol]);
      end
      cl_bumped_total_q <= sum;
      cl_used_count_q   <= used;
    end
    if (cl_state_q == CL_THRESHOLD) begin
      for (int level = 0; level < CL_LEVELS; level++) begin
        cl_threshold_q[level] <= CL_BUMPED_WIDTH'((cl_bumped_total_q +
                                                   CL_BUMPED_WIDTH'((1 << level) - 1)) >> level);
      end
    end
    if (cl_state_q == CL_SHANNON) begin
      for (int symbol = 0; symbol < CL_SYMBOLS; symbol++) begin
        logic [2:0] shannon;
        shannon = 3'd1;
        for (int level = 1; level < CL_LEVELS; level++) begin
          if (cl_bumped_q[symbol] < cl_threshold_q[level]) begin
            shannon = shannon + 1'b1;
          end
        end
        cl_shannon_q[symbol] <= shannon;
      end
    end
    if (cl_state_q == CL_LEVEL) begin
      for (int level = 0; level <= CL_LEVELS; level++) begin
        logic [CL_RANK_WIDTH-1:0] count;
        count = '0;
        for (int symbol = 0; symbol < CL_SYMBOLS; symbol++) begin
          count = count + CL_RANK_WIDTH'(cl_used_q[symbol] && (cl_shannon_q[symbol] == 3'(level)));
        end
        cl_level_count_q[level] <= count;
      end
    end
  end

  // Fill: level l takes max(C(l) - P, 2a - (U - P)) symbols
  fill_t fill_cumulative;
  fill_t fill_required;
  fill_t fill_closing;
  fill_t fill_take;

  always_comb begin
    fill_cumulative = cl_cumulative_q + fill_t'(cl_level_count_q[cl_level_q]);
    fill_required = fill_cumulative - cl_placed_q;
    fill_closing = (cl_slots_q <<< 1) - (fill_t'(cl_used_count_q) - cl_placed_q);
    fill_take = (fill_required > fill_closing) ? fill_required : fill_closing;
    if (fill_take < 0) begin
      fill_take = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (cl_state_q == CL_LEVEL) begin
      cl_slots_q      <= fill_t'(2);
      cl_placed_q     <= '0;
      cl_cumulative_q <= '0;
      cl_filled_q     <= '0;
    end
    if (cl_state_q == CL_FILL) begin
      cl_cumulative_q <= fill_cumulative;
      cl_placed_q <= cl_placed_q + fill_take;
      cl_slots_q <= (cl_slots_q - fill_take) <<< 1;
      cl_filled_q[cl_level_q] <= CL_RANK_WIDTH'(cl_placed_q + fill_take);
    end
  end

  // Rank in (Shannon length, symbol) order, then the length of the rank
  always_ff @(posedge clk) begin
    if (cl_state_q == CL_RANK) begin
      for (int symbol = 0; symbol < CL_SYMBOLS; symbol++) begin
        logic [CL_RANK_WIDTH-1:0] rank;
        rank = '0;
        for (int other = 0; other < CL_SYMBOLS; other++) begin
          if (cl_used_q[other] && ((cl_shannon_q[other] < cl_shannon_q[symbol]) ||
                                   ((cl_shannon_q[other] == cl_shannon_q[symbol]) &&
                                    (other < symbol)))) begin
            rank = rank + 1'b1;
          end
        end
        cl_rank_q[symbol] <= rank;
      end
    end
    if (cl_state_q == CL_LENGTH) begin
      for (int symbol = 0; symbol < CL_SYMBOLS; symbol++) begin
        cl_length_t length;
        length = 3'd1;
        for (int level = 1; level < CL_LEVELS; level++) begin
          if (cl_filled_q[level] <= cl_rank_q[symbol]) begin
            length = length + 1'b1;
          end
        end
        cl_lengths_q[symbol] <= cl_used_q[symbol] ? length : '0;
      end
      // Fewer than two used symbols: the used one (or symbol 0) and the
      // lowest other symbol get length 1, so the code is complete
      if (cl_used_count_q < CL_RANK_WIDTH'(2)) begin
        for (int symbol = 0; symbol < CL_SYMBOLS; symbol++) begin
          cl_lengths_q[symbol] <= '0;
        end
        if (cl_used_q == '0 || cl_used_q[0]) begin
          cl_lengths_q[0] <= 3'd1;
          cl_lengths_q[1] <= 3'd1;
        end else begin
          cl_lengths_q[0] <= 3'd1;
          for (int symbol = 1; symbol < CL_SYMBOLS; symbol++) begin
            if (cl_used_q[symbol]) begin
              cl_lengths_q[symbol] <= 3'd1;
            end
          end
        end
      end
    end
  end

  // Header bits: 17 fixed, 3 per code-length length up to HCLEN, every
  // code-length symbol with its code and extra bits
  always_ff @(posedge clk) begin
    if (cl_state_q == CL_PRODUCT) begin
      logic [HEAD_BITS_WIDTH-1:0] sum;
      logic [4:0] hclen;
      sum = '0;
      for (int symbol = 0; symbol < CL_SYMBOLS; symbol++) begin
        sum = sum + HEAD_BITS_WIDTH'(cl_count_q[symbol]) * HEAD_BITS_WIDTH'(cl_lengths_q[symbol]);
      end
      sum = sum + (HEAD_BITS_WIDTH'(cl_count_q[CL_REPEAT]) << 1) +
          HEAD_BITS_WIDTH'(cl_count_q[CL_ZEROS_SHORT]) * HEAD_BITS_WIDTH'(3) +
          HEAD_BITS_WIDTH'(cl_count_q[CL_ZEROS_LONG]) * HEAD_BITS_WIDTH'(7);
      hclen = 5'd4;
      for (int position = 0; position < CL_SYMBOLS; position++) begin
        if ((cl_lengths_q[CL_ORDER[position]] != '0) && (position >= 4)) begin
          hclen = 5'(position + 1);
        end
      end
      cl_product_q <= sum;
      cl_hclen_q   <= hclen;
    end
    if (cl_state_q == CL_BITS) begin
      cl_bits_q <= HEAD_BITS_WIDTH'(FIXED_HEAD_BITS) + cl_product_q +
          HEAD_BITS_WIDTH'(cl_hclen_q) * HEAD_BITS_WIDTH'(3);
    end
  end

  // Code-length code for the header writer
  assign head_write_cl_valid = (cl_state_q == CL_PUSH) && head_push_ready;
  assign head_write_cl = '{
          page_select: cl_id_q.page_select,
          set: cl_id_q.set,
          lengths: cl_lengths_q,
          hclen: cl_hclen_q,
          bits: cl_bits_q
      };

  // Join with the body size of the same set
  head_bits_t head_push;
  head_bits_t head_out;
  logic head_out_valid;
  logic [$clog2(JOIN_DEPTH+1)-1:0] head_count;
  code_sizes_t body_out;
  logic body_out_valid;
  logic body_push_ready;
  logic [$clog2(JOIN_DEPTH+1)-1:0] body_count;
  logic join_take;
  logic [STREAM_BITS_WIDTH-1:0] join_bits;
  logic [STREAM_BITS_WIDTH-1:0] join_bytes;

  assign head_push = '{id: cl_id_q, bits: cl_bits_q};
  assign join_take = head_out_valid && body_out_valid;

  rga_fifo #(
      .DEPTH (JOIN_DEPTH),
      .data_t(head_bits_t)
  ) head_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (cl_state_q == CL_PUSH),
      .in_ready  (head_push_ready),
      .in_data   (head_push),
      .out_valid (head_out_valid),
      .out_ready (join_take),
      .out_data  (head_out),
      .fifo_count(head_count)
  );

  rga_fifo #(
      .DEPTH (JOIN_DEPTH),
      .data_t(code_sizes_t)
  ) body_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (code_head_sizes_valid),
      .in_ready  (body_push_ready),
      .in_data   (code_head_sizes),
      .out_valid (body_out_valid),
      .out_ready (join_take),
      .out_data  (body_out),
      .fifo_count(body_count)
  );

  // A stream past the length field saturates, which no mode rule can pick
  assign join_bits = STREAM_BITS_WIDTH'(head_out.bits) + STREAM_BITS_WIDTH'(body_out.body_bits) +
      STREAM_BITS_WIDTH'(7);
  assign join_bytes = join_bits >> 3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_top_valid <= 1'b0;
    end else begin
      head_top_valid <= join_take;
    end
  end

  always_ff @(posedge clk) begin
    if (join_take) begin
      head_top_size.page_select <= head_out.id.page_select;
      head_top_size.set <= head_out.id.set;
      head_top_size.bytes <= (join_bytes > STREAM_BITS_WIDTH'({CHUNK_LEN_WIDTH{1'b1}})) ?
          '1 : chunk_len_t'(join_bytes);
    end
  end

endmodule
