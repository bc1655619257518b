// Front-end cluster types: map request ids, job sources and queue sizes
package rga_top_front_pkg;

  import rga_pkg::*;

  // Queues and slots of the cluster glue
  localparam int unsigned MAP_QUEUE_DEPTH = 8;
  localparam int unsigned MAP_QUEUE_RESERVE = 4;
  localparam int unsigned FILL_SLOTS = 4;
  localparam int unsigned COMMIT_SLOTS = 4;
  localparam int unsigned FREE_QUEUE_DEPTH = 8;
  localparam int unsigned FILL_JOB_DEPTH = 4;
  localparam int unsigned HOST_QUEUE_DEPTH = READ_TRACKERS;
  localparam int unsigned META_PENDING_WIDTH = 16;

  localparam int unsigned FILL_SLOT_WIDTH = $clog2(FILL_SLOTS);
  localparam int unsigned COMMIT_SLOT_WIDTH = $clog2(COMMIT_SLOTS);
  localparam int unsigned BYTES_WIDTH = CHUNK_LEN_WIDTH + 2;
  localparam int unsigned OFFSET_WIDTH = CHUNK_LEN_WIDTH + 2;

  // Line-poison mask of a raw page: 8 bytes and their CRC after four 1 KB
  // chunks with one CRC each, at expanded byte 4112
  localparam int unsigned MASK_OFFSET = 4 * (CHUNK_1K_BYTES + CRC_BYTES);
  localparam int unsigned MASK_BYTES = 8;

  // Placements of one read tag, counted modulo 16. A host read's job carries
  // the count in its frame field, so a poison request of an earlier read of
  // a reused tag can be told apart.
  localparam int unsigned TAG_GENERATION_WIDTH = 4;
  typedef logic [TAG_GENERATION_WIDTH-1:0] tag_generation_t;

  // The owner of a map request, in the top bits of its id
  typedef enum logic [1:0] {
    MAP_ID_READ   = 2'd0,
    MAP_ID_EVICT  = 2'd1,
    MAP_ID_COMMIT = 2'd2,
    MAP_ID_ZERO   = 2'd3
  } front_map_owner_e;

  typedef struct packed {
    front_map_owner_e owner;
    logic [7:0] index;
  } front_map_id_t;

  // Zero-range steps and poison requests share an owner and differ by index
  localparam logic [7:0] MAP_INDEX_ZERO = 8'd0;
  localparam logic [7:0] MAP_INDEX_POISON = 8'd1;

  // A host read or one fill chunk on its way to the job builder. A mask job
  // reads a raw page's line-poison mask and its CRC instead of a chunk.
  typedef struct packed {
    logic fill;
    logic mask;
    read_tag_t tag;
    line_t line;
    frame_t frame;
    map_entry_t entry;
    deadline_t stamp;
  } front_job_src_t;

  // Host line answered by the front end itself (zero page, poisoned page or
  // poisoned line of a raw page). Only the last ends a reader registration.
  typedef struct packed {
    read_tag_t tag;
    logic error;
    logic leave;
  } front_host_line_t;

  // Mask verdict of a host read of a raw page with a line-poison mask
  typedef struct packed {
    read_tag_t tag;
    logic poisoned;
  } front_mask_verdict_t;

  // Fill slot of an eviction whose frame is not full
  typedef enum logic [3:0] {
    FILL_FREE      = 4'd0,
    FILL_LOOKUP    = 4'd1,
    FILL_ENTER     = 4'd2,
    FILL_JOBS      = 4'd3,
    FILL_LINES     = 4'd4,
    FILL_POISON    = 4'd5,
    FILL_LEAVE     = 4'd6,
    FILL_DONE      = 4'd7,
    FILL_MASK      = 4'd8,
    FILL_MASK_WAIT = 4'd9
  } fill_state_e;

  typedef struct packed {
    fill_state_e state;
    page_t page;
    frame_t frame;
    map_entry_t entry;
    epoch_t epoch;
    logic [1:0] chunk;
    logic [LINE_INDEX_WIDTH:0] lines;
    logic [LINE_INDEX_WIDTH:0] poison_sent;
    logic [LINES_PER_PAGE-1:0] mask;
  } fill_slot_t;

  // Commit waiting for its map result
  typedef struct packed {
    logic valid;
    frame_t frame;
    rga_mode_e mode;
    logic [BYTES_WIDTH-1:0] bytes;
  } commit_slot_t;

  // Command sequencer
  typedef enum logic [3:0] {
    CMD_IDLE           = 4'd0,
    CMD_INIT_WAIT      = 4'd1,
    CMD_INIT_SETTLE    = 4'd2,
    CMD_INIT_WRITE     = 4'd3,
    CMD_ZERO_STEP      = 4'd4,
    CMD_ZERO_WAIT      = 4'd5,
    CMD_FLUSH_FRAMES   = 4'd6,
    CMD_FLUSH_MAP      = 4'd7,
    CMD_INVALIDATE_RUN = 4'd8,
    CMD_FINISH         = 4'd9,
    CMD_FLUSH_COMMITS  = 4'd10
  } front_cmd_state_e;

  // Sum of the chunk lengths of an entry, as the statistics count it
  function automatic logic [BYTES_WIDTH-1:0] entry_bytes(input map_entry_t entry);
    return BYTES_WIDTH'(entry.chunk_len[0]) + BYTES_WIDTH'(entry.chunk_len[1]) +
        BYTES_WIDTH'(entry.chunk_len[2]) + BYTES_WIDTH'(entry.chunk_len[3]);
  endfunction

  // Modes with one chunk for the whole page
  function automatic logic mode_4k(input rga_mode_e mode);
    return (mode == MODE_LZ4_4K) || (mode == MODE_DEFL_4K);
  endfunction

  // Raw pages that keep a line-poison mask after their last chunk
  function automatic logic entry_masked(input map_entry_t entry);
    return entry.poison && (entry.mode == MODE_RAW);
  endfunction

  // Entries whose every line reads as poisoned
  function automatic logic entry_poisoned(input map_entry_t entry);
    return entry.poison && (entry.mode != MODE_RAW);
  endfunction

endpackage
