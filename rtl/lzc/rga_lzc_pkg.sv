// rga_lzc unit types and constants
package rga_lzc_pkg;

  // Geometry
  localparam int unsigned LANES = rga_pkg::LZC_BYTES_PER_CYCLE;
  localparam int unsigned LOOKAHEAD_LANES = 2 * LANES;
  localparam int unsigned NEAR_DISTANCES = rga_pkg::NEAR_WINDOW_BYTES;
  localparam int unsigned COLUMNS = NEAR_DISTANCES + 1;
  localparam int unsigned FAR_COLUMN = NEAR_DISTANCES;
  localparam int unsigned COLUMN_WIDTH = $clog2(COLUMNS);
  localparam int unsigned POS_WIDTH = rga_pkg::PAGE_OFFSET_WIDTH;
  localparam int unsigned BEAT_WIDTH = 9;
  localparam int unsigned BEAT_DATA_WIDTH = LANES * 8;
  localparam int unsigned LANE_INDEX_WIDTH = $clog2(LANES);
  localparam int unsigned LANE_COUNT_WIDTH = $clog2(LANES + 1);

  // Candidate length; 8 means at least 8 and open for extension
  localparam int unsigned CAND_LEN_WIDTH = 4;

  // Far window: hash of 4 bytes, inserted every 4th position
  localparam int unsigned HASH_WIDTH = 8;
  localparam int unsigned HASH_BUCKETS = 1 << HASH_WIDTH;
  localparam int unsigned HASH_TAG_WIDTH = 6;
  localparam int unsigned HASH_STRIDE_LOG2 = 2;
  localparam int unsigned HASH_POS_WIDTH = POS_WIDTH - HASH_STRIDE_LOG2;
  localparam int unsigned FAR_MIN_DIST = NEAR_DISTANCES + 1;
  localparam int unsigned HISTORY_BANKS = 4;
  localparam int unsigned HISTORY_BANK_DEPTH = 2 * rga_pkg::LZC_BEATS_PER_PAGE / HISTORY_BANKS;

  // Output buffering and match records
  localparam int unsigned OUT_DEPTH = 64;
  localparam int unsigned OUT_INDEX_WIDTH = $clog2(OUT_DEPTH);
  localparam int unsigned OUT_COUNT_WIDTH = $clog2(OUT_DEPTH + 1);
  localparam int unsigned RECORDS = 2 * OUT_DEPTH;
  localparam int unsigned RECORD_INDEX_WIDTH = $clog2(RECORDS);
  localparam int unsigned EVENTS_PER_BEAT = 2;

  // Shaping model cycle counter
  localparam int unsigned SHAPE_CYCLE_WIDTH = 9;

  // A candidate that matches all 8 lookahead bytes wins over a shorter
  // distance that matches fewer. Below that a match needs 5 bytes, because a
  // 4-byte match at the shortest distance so often blocks a longer one behind
  // it that it costs more than it saves.
  localparam int unsigned PARSE_MIN_LEN = 5;

  typedef logic [POS_WIDTH-1:0] pos_t;
  typedef logic [rga_pkg::MATCH_DIST_WIDTH-1:0] dist_t;
  typedef logic [rga_pkg::MATCH_LEN_WIDTH-1:0] len_t;
  typedef logic [BEAT_WIDTH-1:0] beat_t;
  typedef logic [COLUMN_WIDTH-1:0] column_t;
  typedef logic [RECORD_INDEX_WIDTH-1:0] record_index_t;
  typedef logic [LANES-1:0][NEAR_DISTANCES-1:0] near_hits_t;

  // Beat bookkeeping carried down the pipeline
  typedef struct packed {
    beat_t beat;
    logic  last;
    logic  zero;
    logic  parity;
  } beat_info_t;

  // Best match of one lane for one stream
  typedef struct packed {
    logic [CAND_LEN_WIDTH-1:0] len;
    dist_t                     distance;
    column_t                   column;
  } cand_t;

  // Match found by a parser, reported once its end is known
  typedef struct packed {
    logic          valid;
    record_index_t index;
    pos_t          start;
    pos_t          finish;
    dist_t         distance;
  } match_event_t;

  // Shaping verdict for one match
  typedef struct packed {
    logic  keep;
    len_t  len;
    dist_t distance;
  } match_record_t;

  typedef rga_pkg::lane_kind_e [LANES-1:0] lane_kinds_t;

  // One parsed beat waiting in the output buffer
  typedef struct packed {
    logic [BEAT_DATA_WIDTH-1:0] data;
    lane_kinds_t                kinds_4k;
    lane_kinds_t                kinds_1k;
    beat_t                      beat;
    logic                       last;
    logic                       zero;
  } out_entry_t;

  // Sideband of every output beat; zero is meaningful with the last beat
  typedef struct packed {
    rga_pkg::evict_job_t job;
    logic                zero;
  } lzc_side_t;

  // Histogram read port
  localparam int unsigned HIST_LITLEN_SYMBOLS = 286;
  localparam int unsigned HIST_DIST_SYMBOLS = 30;
  localparam int unsigned HIST_SYMBOLS = HIST_LITLEN_SYMBOLS + HIST_DIST_SYMBOLS;
  localparam int unsigned HIST_SYMBOL_WIDTH = 9;
  localparam int unsigned HIST_COUNT_WIDTH = 13;
  localparam int unsigned HIST_SETS = 5;
  localparam int unsigned HIST_SET_WIDTH = 3;
  localparam int unsigned HIST_WORD_COUNTS = 4;
  localparam int unsigned HIST_WORDS = (HIST_SYMBOLS + HIST_WORD_COUNTS - 1) / HIST_WORD_COUNTS;
  localparam int unsigned HIST_WORD_WIDTH = $clog2(HIST_WORDS);
  localparam int unsigned HIST_DIST_BASE_WORD = HIST_LITLEN_SYMBOLS / HIST_WORD_COUNTS;
  localparam int unsigned HIST_LANE_COUNT_WIDTH = 10;

  typedef logic [HIST_WORD_COUNTS-1:0][HIST_COUNT_WIDTH-1:0] hist_counts_t;

  // Counts of symbols 4*word to 4*word+3 of one histogram
  typedef struct packed {
    logic                       page_select;
    logic [HIST_SET_WIDTH-1:0]  set;
    logic [HIST_WORD_WIDTH-1:0] word;
  } hist_addr_t;

  // Symbol totals of a closed histogram: literals plus matches, and matches
  typedef struct packed {
    logic [HIST_COUNT_WIDTH-1:0] litlen;
    logic [HIST_COUNT_WIDTH-1:0] distance;
  } hist_totals_t;

  typedef struct packed {
    logic                      page_select;
    logic [HIST_SET_WIDTH-1:0] set;
    hist_totals_t              totals;
  } hist_done_t;

endpackage
