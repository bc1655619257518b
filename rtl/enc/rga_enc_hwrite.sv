// Deflate header and code writer. The code lengths of every set are copied
// into a buffer as they arrive. A backward pass gives each position the
// number of positions left in its run, and a forward pass then writes the
// set's canonical codes into the code store and its dynamic header, run-length
// coded with the code-length code, into the header store. Each position emits
// at most one code-length symbol, so the forward pass takes four per cycle.
module rga_enc_hwrite
  import rga_pkg::*;
  import rga_lzc_pkg::*;
  import rga_enc_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                code_write_lengths_valid,
    input  code_word_t                          code_write_lengths,
    input  logic                                head_write_cl_valid,
    input  cl_code_t                            head_write_cl,
    output logic                                write_store_code_valid,
    output code_addr_t                          write_store_code_addr,
    output code_entries_t                       write_store_code,
    output logic                                write_store_head_valid,
    output head_addr_t                          write_store_head_addr,
    output logic          [ HEAD_WORD_BITS-1:0] write_store_head,
    output logic                                write_store_open_valid,
    output logic          [     RING_WIDTH-1:0] write_store_open_ring,
    output logic          [ HIST_SET_WIDTH-1:0] write_store_open_set,
    output logic                                write_store_bits_valid,
    output logic          [     RING_WIDTH-1:0] write_store_bits_ring,
    output logic          [ HIST_SET_WIDTH-1:0] write_store_bits_set,
    output logic          [HEAD_BITS_WIDTH-1:0] write_store_bits
);

  localparam int unsigned WORDS = HIST_WORDS;
  localparam int unsigned WORD_WIDTH = HIST_WORD_WIDTH;
  localparam int unsigned COUNTS = HIST_WORD_COUNTS;
  localparam int unsigned LEVELS = CODE_MAX_BITS + 1;
  localparam int unsigned ALPHABETS = 2;
  localparam int unsigned BANKS = 3;
  localparam int unsigned BANK_WIDTH = 2;
  localparam int unsigned LENGTH_DEPTH = (2 ** BANK_WIDTH) * (2 ** WORD_WIDTH);
  localparam int unsigned LENGTH_BITS = COUNTS * CODE_LEN_WIDTH;
  localparam int unsigned RUN_WIDTH = HIST_SYMBOL_WIDTH;
  localparam int unsigned REM_DEPTH = 2 * (2 ** WORD_WIDTH);
  localparam int unsigned REM_BITS = COUNTS * RUN_WIDTH;
  localparam int unsigned BL_WIDTH = HIST_SYMBOL_WIDTH;
  localparam int unsigned BASE_WIDTH = CODE_WIDTH + 1;
  localparam int unsigned PAGE_SETS = HIST_SETS;
  localparam int unsigned CL_LEVELS = 8;

  typedef logic [HIST_SYMBOL_WIDTH-1:0] symbol_t;
  typedef logic [CODE_LEN_WIDTH-1:0] length_t;
  typedef logic [RUN_WIDTH-1:0] run_t;
  typedef logic [BASE_WIDTH-1:0] base_t;
  typedef logic [BL_WIDTH-1:0] bl_t;
  typedef bl_t [ALPHABETS-1:0][LEVELS-1:0] level_counts_t;

  // Nonzero lengths of one word added to their alphabet's count per length.
  // Every count compares the four lanes at once, so no count waits on
  // another.
  function automatic level_counts_t add_lengths(input level_counts_t counts,
                                                input logic [WORD_WIDTH-1:0] word,
                                                input logic [LENGTH_BITS-1:0] lengths);
    level_counts_t result;
    for (int alphabet = 0; alphabet < ALPHABETS; alphabet++) begin
      for (int level = 0; level < LEVELS; level++) begin
        logic [$clog2(COUNTS+1)-1:0] hits;
        hits = '0;
        for (int lane = 0; lane < COUNTS; lane++) begin
          if ((level != 0) &&
              (lengths[lane*CODE_LEN_WIDTH+:CODE_LEN_WIDTH] == CODE_LEN_WIDTH'(level)) &&
              (({word, 2'(lane)} >= symbol_t'(HIST_LITLEN_SYMBOLS)) == (alphabet != 0))) begin
            hits = hits + 1'b1;
          end
        end
        result[alphabet][level] = counts[alphabet][level] + BL_WIDTH'(hits);
      end
    end
    return result;
  endfunction

  // Set as it goes from the copy to the backward pass
  typedef struct packed {
    logic [RING_WIDTH-1:0] ring;
    logic [HIST_SET_WIDTH-1:0] set;
    logic [BANK_WIDTH-1:0] bank;
    symbol_t litlen_end;
    symbol_t dist_end;
    bl_t [ALPHABETS-1:0][LEVELS-1:0] bl_count;
  } copy_desc_t;

  // Set as it goes from the backward pass to the forward pass
  typedef struct packed {
    logic [RING_WIDTH-1:0] ring;
    logic [HIST_SET_WIDTH-1:0] set;
    logic [BANK_WIDTH-1:0] bank;
    logic rem_bank;
    symbol_t litlen_end;
    symbol_t dist_end;
    base_t [ALPHABETS-1:0][LEVELS-1:0] base;
  } rem_desc_t;

  function automatic logic symbol_active(input symbol_t symbol, input symbol_t litlen_end,
                                         input symbol_t dist_end);
    return (symbol < litlen_end) ||
        ((symbol >= symbol_t'(HIST_LITLEN_SYMBOLS)) && (symbol < dist_end));
  endfunction

  // Copy
  logic [BANK_WIDTH-1:0] copy_bank_q;
  logic [1:0] copy_generation_q;
  logic [1:0][2:0] copy_sets_q;
  bl_t [ALPHABETS-1:0][LEVELS-1:0] copy_bl_q;
  bl_t [ALPHABETS-1:0][LEVELS-1:0] copy_bl_next;
  logic copy_first;
  logic copy_end;
  copy_desc_t copy_push;
  logic copy_push_ready;
  logic [1:0] copy_count;

  assign copy_first = (code_write_lengths.word == '0);
  assign copy_end = code_write_lengths_valid && (code_write_lengths.word == WORD_WIDTH'(WORDS - 1));

  assign copy_bl_next = add_lengths(
      copy_first ? '0 : copy_bl_q, code_write_lengths.word, code_write_lengths.lengths
  );

  always_ff @(posedge clk) begin
    if (code_write_lengths_valid) begin
      copy_bl_q <= copy_bl_next;
    end
  end

  // A page's sets share its store slot, which advances after its fifth set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_bank_q       <= '0;
      copy_generation_q <= '0;
      copy_sets_q       <= '0;
    end else if (copy_end) begin
      copy_bank_q <= (copy_bank_q == BANK_WIDTH'(BANKS - 1)) ? '0 : copy_bank_q + 1'b1;
      if (copy_sets_q[code_write_lengths.page_select] == 3'(PAGE_SETS - 1)) begin
        copy_sets_q[code_write_lengths.page_select] <= '0;
        copy_generation_q[code_write_lengths.page_select] <=
            !copy_generation_q[code_write_lengths.page_select];
      end else begin
        copy_sets_q[code_write_lengths.page_select] <=
            copy_sets_q[code_write_lengths.page_select] + 1'b1;
      end
    end
  end

  assign copy_push = '{
          ring: {
            copy_generation_q[code_write_lengths.page_select], code_write_lengths.page_select
          },
          set: code_write_lengths.set,
          bank: copy_bank_q,
          litlen_end: code_write_lengths.litlen_end,
          dist_end: code_write_lengths.dist_end,
          bl_count: copy_bl_next
      };

  // A set's store entries become stale when its copy starts
  assign write_store_open_valid = code_write_lengths_valid && copy_first;
  assign write_store_open_ring = {
    copy_generation_q[code_write_lengths.page_select], code_write_lengths.page_select
  };
  assign write_store_open_set = code_write_lengths.set;

  // Two copies of the length buffer, one for each pass
  logic back_read;
  logic [BANK_WIDTH+WORD_WIDTH-1:0] back_read_addr;
  logic [LENGTH_BITS-1:0] back_rdata;
  logic fore_read;
  logic [BANK_WIDTH+WORD_WIDTH-1:0] fore_read_addr;
  logic [LENGTH_BITS-1:0] fore_rdata;

  rga_ram_1r1w #(
      .DEPTH(LENGTH_DEPTH),
      .WIDTH(LENGTH_BITS)
  ) back_ram (
      .clk           (clk),
      .ram_read      (back_read),
      .ram_read_addr (back_read_addr),
      .ram_rdata     (back_rdata),
      .ram_write     (code_write_lengths_valid),
      .ram_write_addr({copy_bank_q, code_write_lengths.word}),
      .ram_wdata     (code_write_lengths.lengths)
  );

  rga_ram_1r1w #(
      .DEPTH(LENGTH_DEPTH),
      .WIDTH(LENGTH_BITS)
  ) fore_ram (
      .clk           (clk),
      .ram_read      (fore_read),
      .ram_read_addr (fore_read_addr),
      .ram_rdata     (fore_rdata),
      .ram_write     (code_write_lengths_valid),
      .ram_write_addr({copy_bank_q, code_write_lengths.word}),
      .ram_wdata     (code_write_lengths.lengths)
  );

  copy_desc_t back_desc;
  logic back_desc_valid;
  logic back_start;

  rga_fifo #(
      .DEPTH (2),
      .data_t(copy_desc_t)
  ) copy_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (copy_end),
      .in_ready  (copy_push_ready),
      .in_data   (copy_push),
      .out_valid (back_desc_valid),
      .out_ready (back_start),
      .out_data  (back_desc),
      .fifo_count(copy_count)
  );

  // Backward pass: positions left in each run
  logic back_active_q;
  logic [WORD_WIDTH-1:0] back_word_q;
  copy_desc_t back_desc_q;
  logic back_rem_bank_q;
  logic [3:0] back_level_q;
  base_t [ALPHABETS-1:0][LEVELS-1:0] back_base_q;
  logic fore_push_ready;

  assign back_start = !back_active_q && back_desc_valid && fore_push_ready;
  assign back_read = back_active_q;
  assign back_read_addr = {back_desc_q.bank, back_word_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      back_active_q <= 1'b0;
      back_word_q   <= '0;
      back_level_q  <= '0;
    end else if (back_start) begin
      back_active_q <= 1'b1;
      back_word_q   <= WORD_WIDTH'(WORDS - 1);
      back_level_q  <= 4'd1;
    end else if (back_active_q) begin
      back_word_q <= back_word_q - 1'b1;
      if (back_word_q == '0) begin
        back_active_q <= 1'b0;
      end
      if (back_level_q != '0) begin
        back_level_q <= (back_level_q == 4'(LEVELS - 1)) ? '0 : back_level_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (back_start) begin
      back_desc_q <= back_desc;
      back_base_q <= '0;
    end else if (back_active_q && (back_level_q != '0)) begin
      // Canonical first code of each length, one length per cycle
      for (int alphabet = 0; alphabet < ALPHABETS; alphabet++) begin
        back_base_q[alphabet][back_level_q] <= (back_base_q[alphabet][back_level_q-1] +
                                                base_t'(back_desc_q.bl_count[alphabet][back_level_q-1]))
            << 1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      back_rem_bank_q <= 1'b0;
    end else if (back_start) begin
      back_rem_bank_q <= !back_rem_bank_q;
    end
  end

  logic back_valid_b1;
  logic back_first_b1;
  logic back_last_b1;
  logic [WORD_WIDTH-1:0] back_word_b1;
  logic run_open_q;
  length_t run_value_q;
  run_t run_count_q;
  logic run_open;
  length_t run_value;
  run_t run_count;
  run_t [COUNTS-1:0] rem_b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      back_valid_b1 <= 1'b0;
    end else begin
      back_valid_b1 <= back_read;
    end
  end

  always_ff @(posedge clk) begin
    if (back_read) begin
      back_word_b1  <= back_word_q;
      back_first_b1 <= (back_word_q == WORD_WIDTH'(WORDS - 1));
      back_last_b1  <= (back_word_q == '0);
    end
  end

  always_comb begin
    run_open  = !back_first_b1 && run_open_q;
    run_value = run_value_q;
    run_count = run_count_q;
    rem_b1    = '0;
    for (int lane = COUNTS - 1; lane >= 0; lane--) begin
      symbol_t symbol;
      length_t value;
      symbol = {back_word_b1, 2'(lane)};
      value  = back_rdata[lane*CODE_LEN_WIDTH+:CODE_LEN_WIDTH];
      if (symbol_active(symbol, back_desc_q.litlen_end, back_desc_q.dist_end)) begin
        if (run_open && (value == run_value)) begin
          run_count = run_count + 1'b1;
        end else begin
          run_open  = 1'b1;
          run_value = value;
          run_count = run_t'(1);
        end
        rem_b1[lane] = run_count;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_open_q <= 1'b0;
    end else if (back_valid_b1) begin
      run_open_q <= run_open;
    end
  end

  always_ff @(posedge clk) begin
    if (back_valid_b1) begin
      run_value_q <= run_value;
      run_count_q <= run_count;
    end
  end

  logic fore_rem_read;
  logic [WORD_WIDTH:0] fore_rem_addr;
  logic [REM_BITS-1:0] fore_rem_rdata;

  rga_ram_1r1w #(
      .DEPTH(REM_DEPTH),
      .WIDTH(REM_BITS)
  ) rem_ram (
      .clk           (clk),
      .ram_read      (fore_rem_read),
      .ram_read_addr (fore_rem_addr),
      .ram_rdata     (fore_rem_rdata),
      .ram_write     (back_valid_b1),
      .ram_write_addr({back_rem_bank_q, back_word_b1}),
      .ram_wdata     (rem_b1)
  );

  rem_desc_t fore_push;
  rem_desc_t fore_desc;
  logic fore_desc_valid;
  logic fore_start;
  logic fore_count;

  assign fore_push = '{
          ring: back_desc_q.ring,
          set: back_desc_q.set,
          bank: back_desc_q.bank,
          rem_bank: back_rem_bank_q,
          litlen_end: back_desc_q.litlen_end,
          dist_end: back_desc_q.dist_end,
          base: back_base_q
      };

  rga_fifo #(
      .DEPTH (1),
      .data_t(rem_desc_t)
  ) rem_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (back_valid_b1 && back_last_b1),
      .in_ready  (fore_push_ready),
      .in_data   (fore_push),
      .out_valid (fore_desc_valid),
      .out_ready (fore_start),
      .out_data  (fore_desc),
      .fifo_count(fore_count)
  );

  cl_code_t cl_out;
  logic cl_out_valid;
  logic cl_push_ready;
  logic [1:0] cl_count;

  rga_fifo #(
      .DEPTH (2),
      .data_t(cl_code_t)
  ) cl_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (head_write_cl_valid),
      .in_ready  (cl_push_ready),
      .in_data   (head_write_cl),
      .out_valid (cl_out_valid),
      .out_ready (fore_start),
      .out_data  (cl_out),
      .fifo_count(cl_count)
  );

  // Forward pass
  typedef enum logic [2:0] {
    FORE_IDLE,
    FORE_RANK,
    FORE_CODE,
    FORE_PREFIX,
    FORE_WORDS,
    FORE_DRAIN,
    FORE_TAIL
  } fore_state_e;

  fore_state_e fore_state_q;
  logic [WORD_WIDTH-1:0] fore_word_q;
  rem_desc_t fore_desc_q;
  cl_code_t fore_cl_q;
  logic [CL_SYMBOLS-1:0][4:0] cl_rank_q;
  logic [CL_LEVELS-1:0][4:0] cl_per_length_q;
  logic [CL_SYMBOLS-1:0][CL_CODE_WIDTH-1:0] cl_reversed_q;
  logic [2:0] drain_q;
  logic pack_busy;
  logic fore_valid_f1;
  logic fore_valid_f2;

  assign fore_start = (fore_state_q == FORE_IDLE) && fore_desc_valid && cl_out_valid;
  assign fore_read = (fore_state_q == FORE_WORDS);
  assign fore_read_addr = {fore_desc_q.bank, fore_word_q};
  assign fore_rem_read = fore_read;
  assign fore_rem_addr = {fore_desc_q.rem_bank, fore_word_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fore_state_q <= FORE_IDLE;
      fore_word_q  <= '0;
      drain_q      <= '0;
    end else begin
      unique case (fore_state_q)
        FORE_IDLE: begin
          if (fore_start) begin
            fore_state_q <= FORE_RANK;
          end
        end
        FORE_RANK: fore_state_q <= FORE_CODE;
        FORE_CODE: fore_state_q <= FORE_PREFIX;
        FORE_PREFIX: begin
          fore_state_q <= FORE_WORDS;
          fore_word_q  <= '0;
        end
        FORE_WORDS: begin
          fore_word_q <= fore_word_q + 1'b1;
          if (fore_word_q == WORD_WIDTH'(WORDS - 1)) begin
            fore_state_q <= FORE_DRAIN;
            drain_q <= '0;
          end
        end
        FORE_DRAIN: begin
          drain_q <= drain_q + 1'b1;
          if ((drain_q >= 3'd4) && !pack_busy && !fore_valid_f1 && !fore_valid_f2) begin
            fore_state_q <= FORE_TAIL;
          end
        end
        FORE_TAIL: fore_state_q <= FORE_IDLE;
        default:   fore_state_q <= FORE_IDLE;
      endcase
    end
  end

  // Code-length code: canonical codes from the lengths, bit-reversed
  always_ff @(posedge clk) begin
    if (fore_start) begin
      fore_desc_q <= fore_desc;
      fore_cl_q   <= cl_out;
    end
    if (fore_state_q == FORE_RANK) begin
      for (int symbol = 0; symbol < CL_SYMBOLS; symbol++) begin
        logic [4:0] rank;
        rank = '0;
        for (int other = 0; other < symbol; other++) begin
          rank = rank + 5'(fore_cl_q.lengths[other] == fore_cl_q.lengths[symbol]);
        end
        cl_rank_q[symbol] <= rank;
      end
      for (int level = 0; level < CL_LEVELS; level++) begin
        logic [4:0] count;
        count = '0;
        for (int symbol = 0; symbol < CL_SYMBOLS; symbol++) begin
          count = count + 5'((level != 0) && (fore_cl_q.lengths[symbol] == CL_LEN_WIDTH'(level)));
        end
        cl_per_length_q[level] <= count;
      end
    end
    if (fore_state_q == FORE_CODE) begin
      logic [CL_LEVELS-1:0][CL_CODE_WIDTH:0] first;
      first = '0;
      for (int level = 1; level < CL_LEVELS; level++) begin
        first[level] = (first[level-1] + (CL_CODE_WIDTH + 1)'(cl_per_length_q[level-1])) << 1;
      end
      for (int symbol = 0; symbol < CL_SYMBOLS; symbol++) begin
        logic [CL_CODE_WIDTH-1:0] code;
        logic [CL_CODE_WIDTH-1:0] reversed;
        code = CL_CODE_WIDTH'(first[fore_cl_q.lengths[symbol]] +
                              (CL_CODE_WIDTH + 1)'(cl_rank_q[symbol]));
        reversed = '0;
        for (int bit_index = 0; bit_index < CL_CODE_WIDTH; bit_index++) begin
          if (bit_index < int'(fore_cl_q.lengths[symbol])) begin
            reversed[bit_index] = code[int'(fore_cl_q.lengths[symbol])-1-bit_index];
          end
        end
        cl_reversed_q[symbol] <= reversed;
      end
    end
  end

  // Words of the forward pass
  logic [WORD_WIDTH-1:0] fore_word_f1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fore_valid_f1 <= 1'b0;
    end else begin
      fore_valid_f1 <= fore_read;
    end
  end

  always_ff @(posedge clk) begin
    if (fore_read) begin
      fore_word_f1 <= fore_word_q;
    end
  end

  // Runs: the first position of a run knows its length from the backward
  // pass, and every position knows how far into its run it is
  logic head_open_q;
  length_t head_value_q;
  run_t head_length_q;
  logic head_open;
  length_t head_value;
  run_t head_length;
  header_run_t [COUNTS-1:0] run_f1;

  always_comb begin
    head_open   = !(fore_word_f1 == '0) && head_open_q;
    head_value  = head_value_q;
    head_length = head_length_q;
    run_f1      = '0;
    for (int lane = 0; lane < COUNTS; lane++) begin
      symbol_t symbol;
      symbol = {fore_word_f1, 2'(lane)};
      run_f1[lane].value = fore_rdata[lane*CODE_LEN_WIDTH+:CODE_LEN_WIDTH];
      run_f1[lane].rem = fore_rem_rdata[lane*RUN_WIDTH+:RUN_WIDTH];
      if (symbol_active(symbol, fore_desc_q.litlen_end, fore_desc_q.dist_end)) begin
        if (!head_open || (run_f1[lane].value != head_value)) begin
          head_open   = 1'b1;
          head_value  = run_f1[lane].value;
          head_length = run_f1[lane].rem;
        end
        run_f1[lane].active = 1'b1;
        run_f1[lane].length = head_length;
        run_f1[lane].offset = head_length - run_f1[lane].rem;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_open_q <= 1'b0;
    end else if (fore_valid_f1) begin
      head_open_q <= head_open;
    end
  end

  always_ff @(posedge clk) begin
    if (fore_valid_f1) begin
      head_value_q  <= head_value;
      head_length_q <= head_length;
    end
  end

  header_run_t [COUNTS-1:0] run_f2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fore_valid_f2 <= 1'b0;
    end else begin
      fore_valid_f2 <= fore_valid_f1;
    end
  end

  always_ff @(posedge clk) begin
    if (fore_valid_f1) begin
      run_f2 <= run_f1;
    end
  end

  // Canonical codes of the set: first code of the length, plus the symbols
  // of that length seen before
  bl_t [ALPHABETS-1:0][LEVELS-1:0] seen_q;
  code_entries_t code_f1;

  always_comb begin
    for (int lane = 0; lane < COUNTS; lane++) begin
      symbol_t symbol;
      length_t value;
      logic alphabet;
      base_t code;
      logic [CODE_WIDTH-1:0] reversed;
      bl_t ahead;
      symbol = {fore_word_f1, 2'(lane)};
      value = fore_rdata[lane*CODE_LEN_WIDTH+:CODE_LEN_WIDTH];
      alphabet = (symbol >= symbol_t'(HIST_LITLEN_SYMBOLS));
      ahead = '0;
      for (int earlier = 0; earlier < lane; earlier++) begin
        if ((fore_rdata[earlier*CODE_LEN_WIDTH+:CODE_LEN_WIDTH] == value) &&
            (({fore_word_f1, 2'(earlier)} >= symbol_t'(HIST_LITLEN_SYMBOLS)) == alphabet)) begin
          ahead = ahead + 1'b1;
        end
      end
      code = fore_desc_q.base[alphabet][value] + base_t'(seen_q[alphabet][value]) + base_t'(ahead);
      reversed = '0;
      for (int bit_index = 0; bit_index < CODE_WIDTH; bit_index++) begin
        if (bit_index < int'(value)) begin
          reversed[bit_index] = code[int'(value)-1-bit_index];
        end
      end
      code_f1[lane].code   = (value == '0) ? '0 : reversed;
      code_f1[lane].length = value;
    end
  end

  bl_t [ALPHABETS-1:0][LEVELS-1:0] seen_next;

  assign seen_next = add_lengths(seen_q, fore_word_f1, fore_rdata);

  always_ff @(posedge clk) begin
    if (fore_state_q == FORE_PREFIX) begin
      seen_q <= '0;
    end else if (fore_valid_f1) begin
      seen_q <= seen_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_store_code_valid <= 1'b0;
    end else begin
      write_store_code_valid <= fore_valid_f1;
    end
  end

  always_ff @(posedge clk) begin
    if (fore_valid_f1) begin
      write_store_code_addr <= '{
          ring: fore_desc_q.ring,
          set: fore_desc_q.set,
          word: fore_word_f1
      };
      write_store_code <= code_f1;
    end
  end

  // Header bits, packed into the header store
  rga_enc_hpack hpack (
      .clk                  (clk),
      .rst_n                (rst_n),
      .write_pack_start     (fore_state_q == FORE_RANK),
      .write_pack_prefix    (fore_state_q == FORE_PREFIX),
      .write_pack_tail      (fore_state_q == FORE_TAIL),
      .write_pack_valid     (fore_valid_f2),
      .write_pack_runs      (run_f2),
      .write_pack_ring      (fore_desc_q.ring),
      .write_pack_set       (fore_desc_q.set),
      .write_pack_litlen_end(fore_desc_q.litlen_end),
      .write_pack_dist_end  (fore_desc_q.dist_end),
      .write_pack_lengths   (fore_cl_q.lengths),
      .write_pack_hclen     (fore_cl_q.hclen),
      .write_pack_codes     (cl_reversed_q),
      .pack_write_busy      (pack_busy),
      .pack_store_head_valid(write_store_head_valid),
      .pack_store_head_addr (write_store_head_addr),
      .pack_store_head      (write_store_head),
      .pack_store_bits      (write_store_bits)
  );

  assign write_store_bits_valid = (fore_state_q == FORE_TAIL);
  assign write_store_bits_ring  = fore_desc_q.ring;
  assign write_store_bits_set   = fore_desc_q.set;

endmodule
