// Deflate header packer of the writer's forward pass. Each position of a
// word gives at most one code-length symbol, which takes its code from the
// set's code-length code and its extra bits, and the header prefix goes in
// first. Words of 128 bits go to header-store addresses 1 and up, and the
// partial last word to address 0.
module rga_enc_hpack
  import rga_pkg::*;
  import rga_lzc_pkg::*;
  import rga_enc_pkg::*;
(
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    input  logic                                                   write_pack_start,
    input  logic                                                   write_pack_prefix,
    input  logic                                                   write_pack_tail,
    input  logic                                                   write_pack_valid,
    input  header_run_t [ HIST_WORD_COUNTS-1:0]                    write_pack_runs,
    input  logic        [       RING_WIDTH-1:0]                    write_pack_ring,
    input  logic        [   HIST_SET_WIDTH-1:0]                    write_pack_set,
    input  logic        [HIST_SYMBOL_WIDTH-1:0]                    write_pack_litlen_end,
    input  logic        [HIST_SYMBOL_WIDTH-1:0]                    write_pack_dist_end,
    input  logic        [       CL_SYMBOLS-1:0][ CL_LEN_WIDTH-1:0] write_pack_lengths,
    input  logic        [      HCLEN_WIDTH-1:0]                    write_pack_hclen,
    input  logic        [       CL_SYMBOLS-1:0][CL_CODE_WIDTH-1:0] write_pack_codes,
    output logic                                                   pack_write_busy,
    output logic                                                   pack_store_head_valid,
    output head_addr_t                                             pack_store_head_addr,
    output logic        [   HEAD_WORD_BITS-1:0]                    pack_store_head,
    output logic        [  HEAD_BITS_WIDTH-1:0]                    pack_store_bits
);

  localparam int unsigned COUNTS = HIST_WORD_COUNTS;
  localparam int unsigned RUN_WIDTH = HIST_SYMBOL_WIDTH;
  localparam int unsigned ITEM_BITS = 14;
  localparam int unsigned WORD_ITEM_BITS = COUNTS * ITEM_BITS;
  localparam int unsigned PREFIX_BITS = 17 + 3 * CL_SYMBOLS;
  localparam int unsigned PACK_IN_BITS = PREFIX_BITS;
  localparam int unsigned ACC_BITS = 2 * HEAD_WORD_BITS;
  localparam int unsigned ACC_COUNT_WIDTH = 9;
  localparam int unsigned SIXTH_MULTIPLIER = 683;
  localparam int unsigned SIXTH_SHIFT = 12;
  localparam int unsigned ZEROS_LONG_MIN = 11;
  localparam int unsigned ZEROS_LONG_MAX = 138;
  localparam int unsigned ZEROS_SHORT_MIN = 3;
  localparam int unsigned REPEAT_MAX = 6;
  localparam int unsigned SYMBOL_REPEAT = 16;
  localparam int unsigned SYMBOL_ZEROS_SHORT = 17;
  localparam int unsigned SYMBOL_ZEROS_LONG = 18;
  localparam int unsigned BLOCK_PREFIX = 5;

  typedef logic [HIST_SYMBOL_WIDTH-1:0] symbol_t;
  typedef logic [RUN_WIDTH-1:0] run_t;

  // One code-length symbol at a position
  typedef struct packed {
    logic emit;
    logic [4:0] symbol;
    logic [6:0] extra;
    logic [2:0] extra_bits;
  } cl_item_t;

  function automatic run_t sixth(input run_t value);
    logic [RUN_WIDTH+SIXTH_SHIFT-1:0] product;
    product = (RUN_WIDTH + SIXTH_SHIFT)'(value) * (RUN_WIDTH + SIXTH_SHIFT)'(SIXTH_MULTIPLIER);
    return run_t'(product >> SIXTH_SHIFT);
  endfunction

  // The code-length symbol of each position, if any
  cl_item_t [COUNTS-1:0] item_f2;

  always_comb begin
    item_f2 = '0;
    for (int lane = 0; lane < COUNTS; lane++) begin
      run_t rem;
      run_t offset;
      run_t length;
      run_t tail;
      run_t zero_end;
      run_t step;
      run_t slot;
      run_t group;
      run_t phase;
      run_t rest;
      run_t groups;
      run_t left;
      rem = write_pack_runs[lane].rem;
      offset = write_pack_runs[lane].offset;
      length = write_pack_runs[lane].length;
      tail = '0;
      zero_end = '0;
      step = (rem > run_t'(ZEROS_LONG_MAX)) ? run_t'(ZEROS_LONG_MAX) : rem;
      slot = offset - 1'b1;
      group = sixth(slot);
      phase = slot - group * run_t'(REPEAT_MAX);
      rest = length - 1'b1;
      groups = sixth(rest);
      left = rest - groups * run_t'(REPEAT_MAX);
      if (length < run_t'(ZEROS_LONG_MIN)) begin
        tail = length;
      end else if (length > run_t'(ZEROS_LONG_MAX) &&
                   length < run_t'(ZEROS_LONG_MAX + ZEROS_LONG_MIN)) begin
        tail = length - run_t'(ZEROS_LONG_MAX);
        zero_end = run_t'(ZEROS_LONG_MAX);
      end else if (length > run_t'(2 * ZEROS_LONG_MAX) &&
                   length < run_t'(2 * ZEROS_LONG_MAX + ZEROS_LONG_MIN)) begin
        tail = length - run_t'(2 * ZEROS_LONG_MAX);
        zero_end = run_t'(2 * ZEROS_LONG_MAX);
      end
      if (!write_pack_runs[lane].active) begin
        item_f2[lane] = '0;
      end else if (write_pack_runs[lane].value == '0) begin
        // 18s of at most 138 from offsets 0, 138 and 276, then a 17 or
        // plain zeros for a rest below 11
        if (((offset == '0) || (offset == run_t'(ZEROS_LONG_MAX)) ||
             (offset == run_t'(2 * ZEROS_LONG_MAX))) && (rem >= run_t'(ZEROS_LONG_MIN))) begin
          item_f2[lane] = '{
              emit: 1'b1,
              symbol: 5'(SYMBOL_ZEROS_LONG),
              extra: 7'(step - run_t'(ZEROS_LONG_MIN)),
              extra_bits: 3'd7
          };
        end else if ((tail != '0) && (offset >= zero_end)) begin
          if (tail >= run_t'(ZEROS_SHORT_MIN)) begin
            if (offset == zero_end) begin
              item_f2[lane] = '{
                  emit: 1'b1,
                  symbol: 5'(SYMBOL_ZEROS_SHORT),
                  extra: 7'(tail - run_t'(ZEROS_SHORT_MIN)),
                  extra_bits: 3'd3
              };
            end
          end else begin
            item_f2[lane] = '{emit: 1'b1, symbol: '0, extra: '0, extra_bits: '0};
          end
        end
      end else if (offset == '0) begin
        item_f2[lane] = '{
            emit: 1'b1,
            symbol: 5'(write_pack_runs[lane].value),
            extra: '0,
            extra_bits: '0
        };
      end else if (group < groups) begin
        // One plain length, then 16s of six repeats, then a 16 for a rest
        // of three to five or plain lengths for a shorter rest
        if (phase == '0) begin
          item_f2[lane] = '{
              emit: 1'b1,
              symbol: 5'(SYMBOL_REPEAT),
              extra: 7'(REPEAT_MAX - 3),
              extra_bits: 3'd2
          };
        end
      end else if (left >= run_t'(3)) begin
        if (phase == '0) begin
          item_f2[lane] = '{
              emit: 1'b1,
              symbol: 5'(SYMBOL_REPEAT),
              extra: 7'(left - run_t'(3)),
              extra_bits: 3'd2
          };
        end
      end else begin
        item_f2[lane] = '{
            emit: 1'b1,
            symbol: 5'(write_pack_runs[lane].value),
            extra: '0,
            extra_bits: '0
        };
      end
    end
  end

  // Header bits of the word's symbols
  logic valid_f3;
  cl_item_t [COUNTS-1:0] item_f3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_f3 <= 1'b0;
    end else begin
      valid_f3 <= write_pack_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (write_pack_valid) begin
      item_f3 <= item_f2;
    end
  end

  logic [WORD_ITEM_BITS-1:0] word_bits_f3;
  logic [5:0] word_count_f3;

  always_comb begin
    word_bits_f3  = '0;
    word_count_f3 = '0;
    for (int lane = 0; lane < COUNTS; lane++) begin
      logic [ITEM_BITS-1:0] bits;
      logic [3:0] count;
      logic [2:0] code_length;
      code_length = write_pack_lengths[item_f3[lane].symbol];
      bits = ITEM_BITS'(write_pack_codes[item_f3[lane].symbol]) |
          (ITEM_BITS'(item_f3[lane].extra) << code_length);
      count = 4'(code_length) + 4'(item_f3[lane].extra_bits);
      if (item_f3[lane].emit) begin
        word_bits_f3  = word_bits_f3 | (WORD_ITEM_BITS'(bits) << word_count_f3);
        word_count_f3 = word_count_f3 + 6'(count);
      end
    end
  end

  // Header packer. The prefix is BFINAL and BTYPE, HLIT, HDIST, HCLEN and the
  // code-length lengths in their transmission order.
  logic pack_valid;
  logic [PACK_IN_BITS-1:0] pack_bits;
  logic [6:0] pack_count;
  logic [PREFIX_BITS-1:0] prefix_bits;
  logic [6:0] prefix_count;

  always_comb begin
    prefix_bits = PREFIX_BITS'(BLOCK_PREFIX);
    prefix_bits[7:3] = 5'(write_pack_litlen_end - symbol_t'(257));
    prefix_bits[12:8] = 5'(write_pack_dist_end - symbol_t'(HIST_LITLEN_SYMBOLS + 1));
    prefix_bits[16:13] = 4'(write_pack_hclen - HCLEN_WIDTH'(4));
    for (int position = 0; position < CL_SYMBOLS; position++) begin
      if (position < int'(write_pack_hclen)) begin
        prefix_bits[17+3*position+:3] = write_pack_lengths[CL_ORDER[position]];
      end
    end
    prefix_count = 7'(17) + 7'(write_pack_hclen) * 7'(3);
  end

  logic valid_f4;
  logic [WORD_ITEM_BITS-1:0] word_bits_f4;
  logic [5:0] word_count_f4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_f4 <= 1'b0;
    end else begin
      valid_f4 <= valid_f3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_f3) begin
      word_bits_f4  <= word_bits_f3;
      word_count_f4 <= word_count_f3;
    end
  end

  assign pack_valid = write_pack_prefix || valid_f4;
  assign pack_bits  = write_pack_prefix ? prefix_bits : PACK_IN_BITS'(word_bits_f4);
  assign pack_count = write_pack_prefix ? prefix_count : 7'(word_count_f4);

  logic [ACC_BITS-1:0] acc_q;
  logic [ACC_COUNT_WIDTH-1:0] acc_count_q;
  logic [HEAD_WORD_WIDTH-1:0] acc_words_q;
  logic acc_emit;
  logic [ACC_COUNT_WIDTH-1:0] acc_base;

  assign acc_emit = (acc_count_q >= ACC_COUNT_WIDTH'(HEAD_WORD_BITS));
  assign acc_base = acc_emit ? acc_count_q - ACC_COUNT_WIDTH'(HEAD_WORD_BITS) : acc_count_q;
  assign pack_write_busy = acc_emit || valid_f3 || valid_f4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_count_q <= '0;
      acc_words_q <= '0;
    end else if (write_pack_start) begin
      acc_count_q <= '0;
      acc_words_q <= '0;
    end else begin
      acc_count_q <= acc_base + (pack_valid ? ACC_COUNT_WIDTH'(pack_count) : '0);
      if (acc_emit) begin
        acc_words_q <= acc_words_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_pack_start) begin
      acc_q <= '0;
    end else begin
      acc_q <= (acc_emit ? (acc_q >> HEAD_WORD_BITS) : acc_q) |
          (pack_valid ? (ACC_BITS'(pack_bits) << acc_base) : '0);
    end
  end

  // Full words go to addresses 1 and up, and the partial last word to 0
  always_comb begin
    pack_store_head_valid = acc_emit || write_pack_tail;
    pack_store_head_addr = '{
        ring: write_pack_ring,
        set: write_pack_set,
        word: acc_emit ? acc_words_q + 1'b1 : '0
    };
    pack_store_head = acc_q[HEAD_WORD_BITS-1:0];
  end

  assign pack_store_bits = HEAD_BITS_WIDTH'({acc_words_q, 7'b0}) + HEAD_BITS_WIDTH'(acc_count_q);

endmodule
