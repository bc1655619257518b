// Encoder types: compressor page-end sideband, sequence records, stage results
package rga_enc_pkg;

  import rga_pkg::*;

  // Page buffering
  localparam int unsigned ENC_SLOTS = 4;
  localparam int unsigned SLOT_WIDTH = 2;
  localparam int unsigned BEAT_WIDTH = 9;
  localparam int unsigned BEATS_PER_PAGE = LZC_BEATS_PER_PAGE;
  localparam int unsigned BEATS_PER_1K = CHUNK_1K_BYTES / LZC_BYTES_PER_CYCLE;
  localparam int unsigned LANES = LZC_BYTES_PER_CYCLE;
  localparam int unsigned BUFFER_DEPTH = ENC_SLOTS * BEATS_PER_PAGE;
  localparam int unsigned BUFFER_ADDR_WIDTH = SLOT_WIDTH + BEAT_WIDTH;

  // LZ4 sequence encoding
  localparam int unsigned LZ4_NIBBLE_MAX = 15;
  localparam int unsigned EXT_COUNT_WIDTH = 5;
  localparam int unsigned ML_EXT_MIN = MATCH_MIN + LZ4_NIBBLE_MAX;
  localparam int unsigned LANE_VECTOR_BYTES = 19;
  localparam int unsigned LANE_LEN_WIDTH = 5;

  // Serializer output
  localparam int unsigned PACKET_BYTES = 32;
  localparam int unsigned PACKET_COUNT_WIDTH = 6;
  localparam int unsigned RING_BYTES = 64;
  localparam int unsigned RING_PTR_WIDTH = 6;
  localparam int unsigned RING_FILL_WIDTH = 7;
  localparam int unsigned OUT_BEAT_BYTES = 16;
  localparam int unsigned OUT_COUNT_WIDTH = 5;

  // Slab-class limit above which a page is stored raw
  localparam int unsigned RAW_CLASS_LIMIT = RAW_CLASS;
  localparam int unsigned CLASS_CALC_WIDTH = 7;
  localparam int unsigned CSR_WIDTH = 16;

  // Deflate code construction
  localparam int unsigned CODE_MAX_BITS = 15;
  localparam int unsigned CODE_LEN_WIDTH = 4;
  localparam int unsigned CODE_BITS_WIDTH = 17;

  // Code lengths of four consecutive symbols of one histogram set, with the
  // end (one past the last nonzero length) of each alphabet
  typedef struct packed {
    logic page_select;
    logic [rga_lzc_pkg::HIST_SET_WIDTH-1:0] set;
    logic [rga_lzc_pkg::HIST_WORD_WIDTH-1:0] word;
    logic [rga_lzc_pkg::HIST_WORD_COUNTS-1:0][CODE_LEN_WIDTH-1:0] lengths;
    logic [rga_lzc_pkg::HIST_SYMBOL_WIDTH-1:0] litlen_end;
    logic [rga_lzc_pkg::HIST_SYMBOL_WIDTH-1:0] dist_end;
  } code_word_t;

  // Bits of a set's symbols and extra bits, end-of-block included
  typedef struct packed {
    logic page_select;
    logic [rga_lzc_pkg::HIST_SET_WIDTH-1:0] set;
    logic [CODE_BITS_WIDTH-1:0] body_bits;
  } code_sizes_t;

  // Deflate header bits of one set: 17 fixed bits, 3 per code-length length
  // and at most 316 run-length symbols of 14 bits
  localparam int unsigned HEAD_BITS_WIDTH = 13;

  // Deflate stream size of one histogram set, header and body
  typedef struct packed {
    logic page_select;
    logic [rga_lzc_pkg::HIST_SET_WIDTH-1:0] set;
    chunk_len_t bytes;
  } deflate_set_size_t;

  // Code-length code of one set, for the header writer
  localparam int unsigned CL_SYMBOLS = 19;
  localparam int unsigned CL_LEN_WIDTH = 3;
  localparam int unsigned HCLEN_WIDTH = 5;

  // RFC 1951 order of the code-length code lengths in the header
  localparam logic [CL_SYMBOLS-1:0][4:0] CL_ORDER = {
    5'd15,
    5'd1,
    5'd14,
    5'd2,
    5'd13,
    5'd3,
    5'd12,
    5'd4,
    5'd11,
    5'd5,
    5'd10,
    5'd6,
    5'd9,
    5'd7,
    5'd8,
    5'd0,
    5'd18,
    5'd17,
    5'd16
  };

  typedef struct packed {
    logic page_select;
    logic [rga_lzc_pkg::HIST_SET_WIDTH-1:0] set;
    logic [CL_SYMBOLS-1:0][CL_LEN_WIDTH-1:0] lengths;
    logic [HCLEN_WIDTH-1:0] hclen;
    logic [HEAD_BITS_WIDTH-1:0] bits;
  } cl_code_t;

  // Deflate stores: four pages of five sets, code words and header words
  localparam int unsigned STORE_PAGES = 4;
  localparam int unsigned RING_WIDTH = 2;
  localparam int unsigned HEAD_WORD_BITS = 128;
  localparam int unsigned HEAD_WORD_WIDTH = 6;
  localparam int unsigned CODE_WIDTH = CODE_MAX_BITS;

  // Canonical code of one symbol, bit-reversed for LSB-first output
  typedef struct packed {
    logic [CODE_WIDTH-1:0] code;
    logic [CODE_LEN_WIDTH-1:0] length;
  } code_entry_t;

  typedef code_entry_t [rga_lzc_pkg::HIST_WORD_COUNTS-1:0] code_entries_t;

  typedef struct packed {
    logic [RING_WIDTH-1:0] ring;
    logic [rga_lzc_pkg::HIST_SET_WIDTH-1:0] set;
    logic [rga_lzc_pkg::HIST_WORD_WIDTH-1:0] word;
  } code_addr_t;

  typedef struct packed {
    logic [RING_WIDTH-1:0] ring;
    logic [rga_lzc_pkg::HIST_SET_WIDTH-1:0] set;
    logic [HEAD_WORD_WIDTH-1:0] word;
  } head_addr_t;

  // Sent by rga_lzc with the transfer of beat 511 (lz_beat_t.last)
  typedef struct packed {logic zero_page;} lz_page_end_t;

  // One LZ4 sequence header, stored at the beat where the sequence starts
  typedef struct packed {
    logic [7:0] token;
    logic [EXT_COUNT_WIDTH-1:0] ext_count;
    logic [7:0] ext_last;
  } seq_record_t;

  // Line-poison mask of a raw page, sent beside the commit header
  typedef struct packed {
    logic mask_valid;
    line_mask_t mask;
  } line_poison_t;

  // Stage 2 result for one buffered page
  typedef struct packed {
    logic drop;
    logic poison;
    rga_mode_e mode;
    logic [SEG_LOG2_WIDTH-1:0] seg_log2;
    slab_class_t slab_class;
    sub_t sub;
    stripe_addr_t start_stripe;
    chunk_len_t [CHUNKS_PER_PAGE-1:0] chunk_len;
  } page_choice_t;

  // Deflate candidate sizes from the Deflate encoder
  typedef struct packed {
    logic valid;
    chunk_len_t size_4k;
    chunk_len_t [CHUNKS_PER_PAGE-1:0] size_1k;
  } deflate_sizes_t;

  // Header queue entry
  typedef struct packed {
    evict_commit_t commit;
    line_poison_t  poison;
  } commit_entry_t;

  // Per-byte flags in the serializer output ring
  typedef struct packed {
    logic page_last;
    logic chunk_last;
  } byte_flags_t;

  // One length position in the header writer's forward pass: its run's
  // length and how far into the run it is
  localparam int unsigned CL_CODE_WIDTH = 7;

  typedef struct packed {
    logic active;
    logic [CODE_LEN_WIDTH-1:0] value;
    logic [rga_lzc_pkg::HIST_SYMBOL_WIDTH-1:0] rem;
    logic [rga_lzc_pkg::HIST_SYMBOL_WIDTH-1:0] length;
    logic [rga_lzc_pkg::HIST_SYMBOL_WIDTH-1:0] offset;
  } header_run_t;

  // Deflate serializer: table loads, bit items of one beat, chunk headers
  localparam int unsigned DEFLATE_ITEM_BITS = 168;
  localparam int unsigned DEFLATE_ITEM_COUNT_WIDTH = 8;

  typedef struct packed {
    logic [RING_WIDTH-1:0] ring;
    logic [rga_lzc_pkg::HIST_SET_WIDTH-1:0] set;
    logic bank;
  } deflate_load_t;

  typedef struct packed {
    logic [DEFLATE_ITEM_BITS-1:0] bits;
    logic [DEFLATE_ITEM_COUNT_WIDTH-1:0] count;
    byte_flags_t flags;
  } deflate_item_t;

  typedef struct packed {
    logic [RING_WIDTH-1:0] ring;
    logic [rga_lzc_pkg::HIST_SET_WIDTH-1:0] set;
    logic [HEAD_BITS_WIDTH-1:0] bits;
  } deflate_chunk_t;

  // Buffer slots are used in turn
  function automatic logic [SLOT_WIDTH-1:0] next_slot(input logic [SLOT_WIDTH-1:0] slot);
    return (slot == SLOT_WIDTH'(ENC_SLOTS - 1)) ? '0 : slot + 1'b1;
  endfunction

endpackage
