// Deflate decoder types, sizes and constant tables
package rga_infl_pkg;

  // Input ring and decode window
  localparam int unsigned RING_BYTES = 128;
  localparam int unsigned RING_INDEX_WIDTH = $clog2(RING_BYTES);
  localparam int unsigned WINDOW_BITS = 64;
  localparam int unsigned WINDOW_BYTES = WINDOW_BITS / 8 + 1;
  localparam int unsigned BEAT_BYTES = rga_pkg::DEC_BUS_BYTES;
  localparam int unsigned BIT_POS_WIDTH = 16;
  localparam int unsigned BYTE_POS_WIDTH = BIT_POS_WIDTH - 3;

  // Huffman codes
  localparam int unsigned MAX_CODE_BITS = 15;
  localparam int unsigned CODE_LEN_WIDTH = 4;
  localparam int unsigned LITLEN_SYMBOLS = 286;
  localparam int unsigned DIST_SYMBOLS = 30;
  localparam int unsigned CL_SYMBOLS = 19;
  localparam int unsigned CL_MAX_BITS = 7;
  localparam int unsigned RANK_WIDTH = 9;
  localparam int unsigned COUNT_WIDTH = 9;
  localparam int unsigned FIRST_WIDTH = 16;
  localparam int unsigned SYMBOL_WIDTH = 9;
  localparam int unsigned DIST_SYMBOL_WIDTH = 5;
  localparam int unsigned CL_SYMBOL_WIDTH = 5;
  localparam int unsigned LENGTHS_WIDTH = 9;
  localparam int unsigned END_OF_BLOCK = 256;
  localparam int unsigned FIRST_LENGTH_SYMBOL = 257;
  localparam int unsigned RUN_MAX = 6;
  localparam int unsigned SPECIALS = LITLEN_SYMBOLS - END_OF_BLOCK;

  // Rank pass groups, and the literal lookup's search over them
  localparam int unsigned RANK_GROUP_SIZE = 16;
  localparam int unsigned LITERAL_GROUPS = END_OF_BLOCK / RANK_GROUP_SIZE;
  localparam int unsigned LITERAL_GROUP_WIDTH = $clog2(LITERAL_GROUPS);
  localparam int unsigned LITERAL_STAGES = LITERAL_GROUP_WIDTH + 1;

  // Output
  localparam int unsigned OUT_POS_WIDTH = 13;
  localparam int unsigned MATCH_LEN_WIDTH = 9;
  localparam int unsigned DIST_WIDTH = 16;
  localparam int unsigned COPY_BYTES = 8;
  localparam int unsigned COPY_COUNT_WIDTH = $clog2(COPY_BYTES + 1);
  localparam int unsigned CHUNK_LINES = rga_pkg::PAGE_BYTES / rga_pkg::LINE_BYTES;
  localparam int unsigned CHUNK_LINE_WIDTH = $clog2(CHUNK_LINES);
  localparam int unsigned HISTORY_BANKS = 2;
  localparam int unsigned HISTORY_BANK_LINES = CHUNK_LINES / HISTORY_BANKS;
  localparam int unsigned ENTRY_QUEUE_DEPTH = 16;
  localparam int unsigned ENTRY_COUNT_WIDTH = $clog2(ENTRY_QUEUE_DEPTH + 1);
  localparam int unsigned SEG_WIDTH = 2;
  localparam int unsigned SEGMENTS = 4;
  localparam int unsigned FORMAT_COUNT_WIDTH = 16;
  localparam int unsigned FORMAT_INCR_WIDTH = 2;

  localparam int unsigned LENGTH_INDEX_WIDTH = 10;
  localparam int unsigned SAVED_BYTES = WINDOW_BYTES;

  typedef logic [BIT_POS_WIDTH-1:0] bit_pos_t;
  typedef logic [BYTE_POS_WIDTH-1:0] byte_pos_t;
  typedef logic [CODE_LEN_WIDTH-1:0] code_len_t;
  typedef logic [RANK_WIDTH-1:0] rank_t;
  typedef logic [COUNT_WIDTH-1:0] count_t;
  typedef logic [FIRST_WIDTH-1:0] first_t;
  typedef logic [SYMBOL_WIDTH-1:0] symbol_t;
  typedef logic [OUT_POS_WIDTH-1:0] out_pos_t;
  typedef logic [MATCH_LEN_WIDTH-1:0] match_len_t;
  typedef logic [DIST_WIDTH-1:0] dist_t;
  typedef logic [CHUNK_LINE_WIDTH-1:0] chunk_line_t;
  typedef logic [SEG_WIDTH-1:0] seg_t;
  typedef logic [7:0] byte_t;
  typedef logic [WINDOW_BITS-1:0] window_t;
  typedef logic [LENGTH_INDEX_WIDTH-1:0] length_index_t;

  // One symbol slot of a canonical table: code length and rank among the
  // symbols of that length, in symbol order
  typedef struct packed {
    code_len_t len;
    rank_t rank;
  } code_slot_t;

  // Per-length summary of a canonical code. The limit is the first code
  // past the length's range.
  typedef struct packed {
    first_t [MAX_CODE_BITS:1] first;
    first_t [MAX_CODE_BITS:1] limit;
  } code_sum_t;

  // A code matched by value: the code left-aligned with its first bit on
  // top, and a mask of its length
  typedef struct packed {
    logic [MAX_CODE_BITS-1:0] code;
    logic [MAX_CODE_BITS-1:0] mask;
  } code_match_t;

  // Format errors, kept for the error count and the testbench
  typedef enum logic [3:0] {
    FMT_NONE        = 4'd0,
    FMT_BLOCK_TYPE  = 4'd1,
    FMT_TOO_MANY    = 4'd2,
    FMT_CL_CODE     = 4'd3,
    FMT_REPEAT      = 4'd4,
    FMT_LITLEN_CODE = 4'd5,
    FMT_DIST_CODE   = 4'd6,
    FMT_NO_EOB_CODE = 4'd7,
    FMT_BAD_SYMBOL  = 4'd8,
    FMT_DIST_FAR    = 4'd9,
    FMT_OVERRUN     = 4'd10,
    FMT_SHORT       = 4'd11,
    FMT_TRUNCATED   = 4'd12
  } fmt_error_e;

  // Decoded work for the copy stage: one or two literals, or one match, with
  // the end of block or a format error marked on the last entry
  typedef struct packed {
    logic [1:0] literals;
    byte_t [1:0] literal;
    logic match;
    match_len_t match_len;
    dist_t distance;
    logic last;
    logic error;
    seg_t seg;
  } infl_entry_t;

  // What a resend sets back: nothing (drop), the whole job (from segment 0),
  // the header from its first bit, a code-length step or a symbol step
  typedef enum logic [2:0] {
    RESTART_DROP    = 3'd0,
    RESTART_FULL    = 3'd1,
    RESTART_PREFIX  = 3'd2,
    RESTART_LENGTHS = 3'd3,
    RESTART_DECODE  = 3'd4
  } restart_kind_e;

  // Decoder state at the start of the step that crosses a segment boundary
  typedef struct packed {
    restart_kind_e kind;
    bit_pos_t read_pos;
    length_index_t length_index;
    code_len_t previous_len;
    out_pos_t out_pos;
  } restart_point_t;

  // Completed line from the copy stage
  typedef struct packed {
    chunk_line_t index;
    rga_pkg::line_data_t data;
    seg_t seg;
    logic error;
  } infl_line_t;

  // Order of the code-length code lengths in the header
  function automatic logic [CL_SYMBOL_WIDTH-1:0] cl_order(input int unsigned position);
    case (position)
      0: return 5'd16;
      1: return 5'd17;
      2: return 5'd18;
      3: return 5'd0;
      4: return 5'd8;
      5: return 5'd7;
      6: return 5'd9;
      7: return 5'd6;
      8: return 5'd10;
      9: return 5'd5;
      10: return 5'd11;
      11: return 5'd4;
      12: return 5'd12;
      13: return 5'd3;
      14: return 5'd13;
      15: return 5'd2;
      16: return 5'd14;
      17: return 5'd1;
      default: return 5'd15;
    endcase
  endfunction

  // Length symbols 257 to 285: extra bits and base
  function automatic logic [2:0] length_extra(input symbol_t symbol);
    if (symbol < 9'd265 || symbol == 9'd285) begin
      return 3'd0;
    end
    return 3'((symbol - 9'd261) >> 2);
  endfunction

  function automatic match_len_t length_base(input symbol_t symbol);
    case (symbol)
      9'd257:  return 9'd3;
      9'd258:  return 9'd4;
      9'd259:  return 9'd5;
      9'd260:  return 9'd6;
      9'd261:  return 9'd7;
      9'd262:  return 9'd8;
      9'd263:  return 9'd9;
      9'd264:  return 9'd10;
      9'd265:  return 9'd11;
      9'd266:  return 9'd13;
      9'd267:  return 9'd15;
      9'd268:  return 9'd17;
      9'd269:  return 9'd19;
      9'd270:  return 9'd23;
      9'd271:  return 9'd27;
      9'd272:  return 9'd31;
      9'd273:  return 9'd35;
      9'd274:  return 9'd43;
      9'd275:  return 9'd51;
      9'd276:  return 9'd59;
      9'd277:  return 9'd67;
      9'd278:  return 9'd83;
      9'd279:  return 9'd99;
      9'd280:  return 9'd115;
      9'd281:  return 9'd131;
      9'd282:  return 9'd163;
      9'd283:  return 9'd195;
      9'd284:  return 9'd227;
      default: return 9'd258;
    endcase
  endfunction

  // Distance symbols 0 to 29: extra bits and base
  function automatic logic [3:0] dist_extra(input logic [DIST_SYMBOL_WIDTH-1:0] symbol);
    if (symbol < 5'd4) begin
      return 4'd0;
    end
    return 4'((symbol >> 1) - 5'd1);
  endfunction

  function automatic dist_t dist_base(input logic [DIST_SYMBOL_WIDTH-1:0] symbol);
    dist_t base;
    if (symbol < 5'd4) begin
      base = dist_t'(symbol) + 1'b1;
    end else begin
      base = (dist_t'({1'b1, symbol[0]}) << ((symbol >> 1) - 5'd1)) + 1'b1;
    end
    return base;
  endfunction

  // Canonical decode of the next code: the shortest length whose prefix lies
  // below that length's limit. A prefix that passed every shorter limit is
  // at or above its own length's first code, so one compare per length is
  // enough. The rank within the length is formed later from the bits.
  function automatic logic [CODE_LEN_WIDTH:0] find_code(input logic [MAX_CODE_BITS-1:0] bits,
                                                        input first_t [MAX_CODE_BITS:1] limit);
    first_t code;
    logic [MAX_CODE_BITS:1] below;
    logic shorter;
    code_len_t len;
    code = '0;
    for (int unsigned length = 1; length <= MAX_CODE_BITS; length++) begin
      code = {code[FIRST_WIDTH-2:0], bits[length-1]};
      below[length] = code < limit[length];
    end
    shorter = 1'b0;
    len = '0;
    for (int unsigned length = 1; length <= MAX_CODE_BITS; length++) begin
      if (below[length] && !shorter) begin
        len = len | code_len_t'(length);
      end
      shorter = shorter || below[length];
    end
    return {shorter, len};
  endfunction

  // Mask of the low n bits
  function automatic logic [15:0] low_mask(input logic [3:0] bits);
    return 16'((17'd1 << bits) - 1'b1);
  endfunction

endpackage
