// LZ4 decoder types and sizes
package rga_lzd_pkg;

  // Executor width
  localparam int unsigned LANES = rga_pkg::LZD_BYTES_PER_CYCLE;
  localparam int unsigned LANE_WIDTH = $clog2(LANES);
  localparam int unsigned LANE_COUNT_WIDTH = LANE_WIDTH + 1;
  localparam int unsigned SLOTS = rga_pkg::LZD_SEQUENCES_PER_CYCLE;
  localparam int unsigned SLOT_WIDTH = $clog2(SLOTS);
  localparam int unsigned SLOT_COUNT_WIDTH = SLOT_WIDTH + 1;

  // Stream buffer and recent-line buffer, both indexed by position modulo their size
  localparam int unsigned STREAM_BYTES = 512;
  localparam int unsigned STREAM_INDEX_WIDTH = $clog2(STREAM_BYTES);
  localparam int unsigned RECENT_LINES = 4;
  localparam int unsigned RECENT_BYTES = RECENT_LINES * rga_pkg::LINE_BYTES;
  localparam int unsigned RECENT_INDEX_WIDTH = $clog2(RECENT_BYTES);

  // History RAM: 64 lines in 16 banks of 4-byte words, one copy per match slot
  localparam int unsigned HISTORY_LINES = rga_pkg::PAGE_BYTES / rga_pkg::LINE_BYTES;
  localparam int unsigned HISTORY_ROW_WIDTH = $clog2(HISTORY_LINES);
  localparam int unsigned BANKS = 16;
  localparam int unsigned BANK_BYTES = rga_pkg::LINE_BYTES / BANKS;
  localparam int unsigned BANK_WIDTH = $clog2(BANKS);

  // Token marks: the stream buffer seen as 64-byte windows of 8-byte groups
  localparam int unsigned WINDOW_BYTES = 64;
  localparam int unsigned WINDOW_OFFSET_WIDTH = $clog2(WINDOW_BYTES);
  localparam int unsigned WINDOWS = STREAM_BYTES / WINDOW_BYTES;
  localparam int unsigned WINDOW_SLOT_WIDTH = $clog2(WINDOWS);
  localparam int unsigned GROUP_BYTES = 8;
  localparam int unsigned GROUPS = WINDOW_BYTES / GROUP_BYTES;
  localparam int unsigned GROUP_OFFSET_WIDTH = $clog2(GROUP_BYTES);
  localparam int unsigned REGION_BYTES = 2 * WINDOW_BYTES;
  localparam int unsigned REGION_INDEX_WIDTH = $clog2(REGION_BYTES);

  // Summaries kept for the pick: its region can start up to two windows past
  // the block built for it in the cycle before
  localparam int unsigned BLOCK_WINDOWS = 4;
  localparam int unsigned BLOCK_BYTES = BLOCK_WINDOWS * WINDOW_BYTES;

  // Window-relative token positions reach past the window by one sequence
  localparam int unsigned REACH_WIDTH = 10;
  localparam int unsigned HOP_WIDTH = 9;

  // Queues
  localparam int unsigned SEQ_QUEUE_DEPTH = 16;
  localparam int unsigned SEQ_INDEX_WIDTH = $clog2(SEQ_QUEUE_DEPTH);
  localparam int unsigned SEQ_COUNT_WIDTH = SEQ_INDEX_WIDTH + 1;

  // Positions within one job, in the compressed stream and in the output
  localparam int unsigned POS_WIDTH = 14;
  localparam int unsigned WINDOW_WIDTH = POS_WIDTH - WINDOW_OFFSET_WIDTH;
  localparam int unsigned LENGTH_WIDTH = 13;
  localparam int unsigned SEG_WIDTH = 2;
  localparam int unsigned SEGMENTS = 4;

  // A literal run this long is never parsed whole, because its tail may not fit
  // in the stream buffer. From OPEN_LITERALS on, a run whose tail has not
  // arrived yet is queued open so that its literals can be executed meanwhile.
  localparam int unsigned LONG_LITERALS = 128;
  localparam int unsigned OPEN_LITERALS = 32;
  localparam int unsigned EXT_SCAN_BYTES = 16;
  localparam int unsigned EXT_SCAN_WIDTH = $clog2(EXT_SCAN_BYTES);

  // Beat width on the input bus
  localparam int unsigned BEAT_BYTES = rga_pkg::DEC_BUS_BYTES;
  localparam int unsigned BEAT_INDEX_WIDTH = $clog2(BEAT_BYTES);

  typedef logic [POS_WIDTH-1:0] pos_t;
  typedef logic [LENGTH_WIDTH-1:0] length_t;
  typedef logic [LANE_COUNT_WIDTH-1:0] lane_count_t;
  typedef logic [LANE_WIDTH-1:0] lane_t;
  typedef logic [SEG_WIDTH-1:0] seg_t;
  typedef logic [WINDOW_WIDTH-1:0] window_t;
  typedef logic [REACH_WIDTH-1:0] reach_t;
  typedef logic [HOP_WIDTH-1:0] hop_t;
  typedef logic [SLOT_COUNT_WIDTH-1:0] slot_count_t;
  typedef logic [7:0] byte_t;

  typedef enum logic {
    LZD_HOST_READ = 1'b0,
    LZD_FILL      = 1'b1
  } lzd_kind_e;

  // Job from the dispatcher
  typedef struct packed {
    rga_pkg::read_tag_t tag;
    lzd_kind_e kind;
    rga_pkg::line_t first_line;
    rga_pkg::line_t req_line;
    rga_pkg::chunk_len_t chunk_len;
    rga_pkg::frame_t frame;
  } lzd_job_t;

  // Fill line to the page buffer
  typedef struct packed {
    rga_pkg::frame_t frame;
    rga_pkg::line_t line;
    rga_pkg::line_data_t data;
    logic error;
  } lzd_fill_line_t;

  // Sequence header summary for a token at one stream position
  typedef struct packed {
    logic long_literals;
    logic open_literals;
    logic multi_ext;
    logic match_ext;
    logic literal_ext;
    logic [3:0] match_nibble;
    logic [8:0] literal_len;
    hop_t hop;
  } lzd_head_t;

  // Where the token walk goes from one window position: on to a later
  // position, held at a token whose header bytes have not arrived, or halted
  // after a literal length with more than one extension byte
  typedef enum logic [1:0] {
    WALK_ON   = 2'd0,
    WALK_HOLD = 2'd1,
    WALK_HALT = 2'd2
  } lzd_walk_kind_e;

  typedef struct packed {
    lzd_walk_kind_e kind;
    reach_t reach;
  } lzd_walk_t;

  // Token classes at one stream position, against the bytes written so far
  typedef struct packed {
    logic full;
    logic final_seq;
    logic open;
    logic multi;
    logic error;
  } lzd_class_t;

  // Token taken by the parser
  typedef struct packed {
    logic valid;
    pos_t pos;
    lzd_head_t head;
    lzd_class_t class_bits;
  } lzd_pick_t;

  // Header from the parse stage to the fetch stage
  typedef enum logic [1:0] {
    HEADER_FULL  = 2'd0,
    HEADER_OPEN  = 2'd1,
    HEADER_CLOSE = 2'd2,
    HEADER_ERROR = 2'd3
  } lzd_header_kind_e;

  typedef struct packed {
    lzd_header_kind_e kind;
    logic close_error;
    logic final_seq;
    logic match_ext;
    logic match_len_known;
    logic [3:0] match_nibble;
    length_t literal_len;
    length_t match_len;
    pos_t token_pos;
    pos_t literal_pos;
    pos_t offset_pos;
    pos_t end_pos;
  } lzd_header_t;

  // Where a sequence sits in the stream and the output, kept for a restart
  typedef struct packed {
    pos_t token_pos;
    pos_t literal_pos;
    length_t literal_len;
    logic match_ext;
    logic [3:0] match_nibble;
    length_t out_len;
  } lzd_check_t;

  // A sequence as the fetch stage finishes it: its checkpoint and where it
  // ends (unbounded for a sequence that stops the parse)
  typedef struct packed {
    logic valid;
    logic unbounded;
    pos_t end_pos;
    lzd_check_t check;
  } lzd_seq_span_t;

  // Decoder state to load at a restart
  typedef struct packed {
    logic open;
    pos_t resume_pos;
    length_t out_len;
    length_t open_len;
    lzd_check_t check;
  } lzd_rewind_t;

  // Sequence queue entry
  typedef struct packed {
    logic error;
    logic final_seq;
    logic open;
    seg_t seg;
    pos_t literal_pos;
    length_t literal_len;
    length_t total_len;
    length_t offset;
  } lzd_seq_t;

  // Close of the open queue entry
  typedef struct packed {
    logic error;
    logic final_seq;
    seg_t seg;
    length_t total_len;
    length_t offset;
  } lzd_close_t;

  // One executor cycle: lanes of up to four sequences, the first one
  // possibly partly done in earlier cycles
  typedef struct packed {
    lane_count_t lit;
    lane_count_t match;
    pos_t literal_pos;
    length_t offset;
    seg_t seg;
  } lzd_slot_plan_t;

  typedef struct packed {
    logic error;
    logic last;
    pos_t out_pos;
    lzd_slot_plan_t [SLOTS-1:0] slot;
    pos_t release_pos;
  } lzd_plan_t;

  // Lane sources in the gather stage
  typedef enum logic [1:0] {
    SOURCE_KEEP  = 2'd0,
    SOURCE_INDEX = 2'd1,
    SOURCE_FAR   = 2'd2
  } lzd_source_e;

  typedef struct packed {
    lzd_source_e source;
    logic [SLOT_WIDTH-1:0] slot;
    logic [LANE_WIDTH:0] index;
  } lzd_lane_sel_t;

  // Line from the gather stage to the output queue
  typedef struct packed {
    logic [5:0] line;
    seg_t seg;
    rga_pkg::line_data_t data;
  } lzd_out_line_t;

  // (j mod d) for lane distances below 32, built at elaboration
  typedef logic [LANES-1:0][LANES-1:0][LANE_WIDTH-1:0] mod_table_t;

  function automatic mod_table_t build_mod_table();
    mod_table_t table_value;
    for (int distance = 0; distance < LANES; distance++) begin
      for (int step = 0; step < LANES; step++) begin
        table_value[distance][step] = (distance == 0) ? '0 : LANE_WIDTH'(step % distance);
      end
    end
    return table_value;
  endfunction

  localparam mod_table_t MOD_TABLE = build_mod_table();

  // Segment holding a stream byte that has arrived: the number of segments
  // that ended at or before it
  function automatic seg_t seg_of(input pos_t position, input logic [SEGMENTS-1:0] end_valid,
                                  input pos_t [SEGMENTS-1:0] end_pos);
    seg_t seg;
    seg = '0;
    for (int index = 0; index < SEGMENTS - 1; index++) begin
      seg = seg + seg_t'(end_valid[index] && (end_pos[index] <= position));
    end
    return seg;
  endfunction

  // Thirty-two bytes of a circular byte buffer from a start index, as a block
  // select followed by a shift, so it maps to a log shifter
  function automatic logic [LANES*8-1:0] stream_window(input logic [STREAM_BYTES*8-1:0] buffer,
                                                       input logic [STREAM_INDEX_WIDTH-1:0] start);
    logic [STREAM_INDEX_WIDTH-LANE_WIDTH-1:0] block;
    logic [2*LANES*8-1:0] pair;
    logic [2*LANES*8-1:0] shifted;
    block = start[STREAM_INDEX_WIDTH-1:LANE_WIDTH];
    pair = {
      buffer[(STREAM_INDEX_WIDTH-LANE_WIDTH)'(block+1'b1)*LANES*8+:LANES*8],
      buffer[block*LANES*8+:LANES*8]
    };
    shifted = pair >> {start[LANE_WIDTH-1:0], 3'b000};
    return shifted[LANES*8-1:0];
  endfunction

  // Thirty-two bytes of a 64-byte window read, lane i taking column
  // (shift + i) modulo 64
  function automatic logic [LANES*8-1:0] window_rotate(input logic [WINDOW_BYTES*8-1:0] window,
                                                       input logic [WINDOW_OFFSET_WIDTH-1:0] shift);
    logic [2*WINDOW_BYTES*8-1:0] shifted;
    shifted = {window, window} >> {shift, 3'b000};
    return shifted[LANES*8-1:0];
  endfunction

  function automatic logic [LANES*8-1:0] recent_window(input logic [RECENT_BYTES*8-1:0] buffer,
                                                       input logic [RECENT_INDEX_WIDTH-1:0] start);
    logic [RECENT_INDEX_WIDTH-LANE_WIDTH-1:0] block;
    logic [2*LANES*8-1:0] pair;
    logic [2*LANES*8-1:0] shifted;
    block = start[RECENT_INDEX_WIDTH-1:LANE_WIDTH];
    pair = {
      buffer[(RECENT_INDEX_WIDTH-LANE_WIDTH)'(block+1'b1)*LANES*8+:LANES*8],
      buffer[block*LANES*8+:LANES*8]
    };
    shifted = pair >> {start[LANE_WIDTH-1:0], 3'b000};
    return shifted[LANES*8-1:0];
  endfunction

endpackage
