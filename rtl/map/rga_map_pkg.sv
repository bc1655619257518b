// Map cache types: requests and results at the page-order pipeline
package rga_map_pkg;

  import rga_pkg::*;

  localparam int unsigned LINE_NUMBER_WIDTH = PAGE_WIDTH - 2;
  localparam int unsigned ENTRY_INDEX_WIDTH = 2;
  localparam int unsigned MAP_LINE_BITS = MAP_ENTRIES_PER_STRIPE * MAP_ENTRY_BYTES * 8;
  localparam int unsigned MAP_CHECK_BITS = CODEWORD_CHECK_BYTES * 8;
  localparam int unsigned WAY_WIDTH = $clog2(MAP_WAYS);
  localparam int unsigned MSHR_WIDTH = $clog2(MAP_MSHRS);

  // Waiting requests behind the MSHRs, and dirty lines on their way out
  localparam int unsigned MAP_WAITERS = 64;
  localparam int unsigned WAITER_WIDTH = $clog2(MAP_WAITERS);
  localparam int unsigned MAP_WB_DEPTH = 8;
  localparam int unsigned WB_WIDTH = $clog2(MAP_WB_DEPTH);

  // Opaque requester id, returned with the result
  localparam int unsigned MAP_ID_WIDTH = 10;

  // Cycles from acceptance at stage A to the result at stage D
  localparam int unsigned MAP_RESULT_LATENCY = 3;

  typedef logic [LINE_NUMBER_WIDTH-1:0] line_number_t;
  typedef logic [MAP_LINE_BITS-1:0] map_line_t;
  typedef logic [MAP_CHECK_BITS-1:0] map_check_t;
  typedef logic [MAP_ID_WIDTH-1:0] map_id_t;
  typedef logic [MSHR_WIDTH-1:0] mshr_t;
  typedef logic [WAITER_WIDTH-1:0] waiter_t;
  typedef logic [WB_WIDTH-1:0] wb_index_t;

  typedef enum logic [1:0] {
    MAP_OP_LOOKUP = 2'd0,
    MAP_OP_COMMIT = 2'd1,
    MAP_OP_ZERO   = 2'd2,
    MAP_OP_POISON = 2'd3
  } map_op_e;

  typedef enum logic {
    MAP_RESULT_FINAL   = 1'b0,
    MAP_RESULT_PENDING = 1'b1
  } map_status_e;

  // One request at stage A. A commit carries its new entry, and a poison
  // request carries the failing location in entry.sub and
  // entry.start_stripe.
  typedef struct packed {
    map_op_e    op;
    map_id_t    id;
    page_t      page;
    map_entry_t entry;
  } map_req_t;

  // Result at stage D. Entry is the one found, before any change the
  // request made. A pending result is followed by exactly one final result
  // with the same id.
  typedef struct packed {
    map_op_e     op;
    map_id_t     id;
    page_t       page;
    map_status_e status;
    mshr_t       mshr;
    logic        applied;
    map_entry_t  entry;
  } map_result_t;

  // Set scan of the flush and invalidate commands
  typedef enum logic {
    MAP_SCAN_FLUSH      = 1'b0,
    MAP_SCAN_INVALIDATE = 1'b1
  } map_scan_mode_e;

  // Sources of stage A, in priority order after a replay
  typedef enum logic [1:0] {
    MAP_SOURCE_REQUEST = 2'd0,
    MAP_SOURCE_REPLAY  = 2'd1,
    MAP_SOURCE_INSTALL = 2'd2,
    MAP_SOURCE_SCAN    = 2'd3
  } map_source_e;

  // Stage A to B
  typedef struct packed {
    map_source_e    source;
    map_req_t       req;
    logic           writes;
    mshr_t          install_mshr;
    logic           mshr_match;
    mshr_t          match_mshr;
    logic           wb_match;
    wb_index_t      wb_match_index;
    map_scan_mode_e scan_mode;
  } map_op_b_t;

  // Uncorrectable map-table stripe, for the error log
  typedef struct packed {
    sub_t         sub;
    stripe_addr_t addr;
  } map_error_t;

endpackage
