// Hazard table types: page operations, stage-A requests, slots and readers
package rga_host_hazard_pkg;

  import rga_pkg::*;

  // Page slots of the hazard table and reader bookkeeping
  localparam int unsigned HAZARD_SLOTS = 64;
  localparam int unsigned SLOT_INDEX_WIDTH = 6;
  localparam int unsigned READERS = READ_TRACKERS + 1;
  localparam int unsigned READER_WIDTH = READ_TAG_WIDTH + 1;
  localparam int unsigned UNRESOLVED_WIDTH = READER_WIDTH;
  localparam int unsigned GENERATIONS = 2;

  // Line RAM banking of rga_pbuf (bank = line[2:0]). A read and a write
  // placed in one cycle must not share a bank, because the page buffer
  // gives a bank's read port to one of them only.
  localparam int unsigned FRAME_BANK_WIDTH = 3;

  typedef logic [FRAME_BANK_WIDTH-1:0] frame_bank_t;

  typedef logic [SLOT_INDEX_WIDTH-1:0] slot_t;
  typedef logic [READER_WIDTH-1:0] reader_t;
  typedef logic [UNRESOLVED_WIDTH-1:0] unresolved_t;

  // Reads of a slot parked beside the read lane, up to every read tag
  typedef logic [READ_TAG_WIDTH:0] parked_t;

  // Host reads use their read tag as reader, and the one scrub step in
  // flight uses the reader after them
  localparam reader_t SCRUB_READER = reader_t'(READ_TRACKERS);

  // Operation codes at stage A. Codes shared with rga_pkg::page_op_e keep
  // their values.
  typedef enum logic [3:0] {
    HAZ_OP_WRITE          = 4'd1,
    HAZ_OP_EVICT_COMMIT   = 4'd2,
    HAZ_OP_FILL_DONE      = 4'd3,
    HAZ_OP_ZERO           = 4'd4,
    HAZ_OP_POISON         = 4'd7,
    HAZ_OP_SCRUB          = 4'd8,
    HAZ_OP_EVICT_START    = 4'd10,
    HAZ_OP_EVICT_WITHDRAW = 4'd11,
    HAZ_OP_DROP           = 4'd12,
    HAZ_OP_CONVERT        = 4'd13
  } haz_op_e;

  // Op-lane sources in round-robin order
  typedef enum logic [2:0] {
    SOURCE_WRITE    = 3'd0,
    SOURCE_VICTIM   = 3'd1,
    SOURCE_WITHDRAW = 3'd2,
    SOURCE_FILL     = 3'd3,
    SOURCE_COMMIT   = 3'd4,
    SOURCE_ZERO     = 3'd5,
    SOURCE_POISON   = 3'd6,
    SOURCE_SCRUB    = 3'd7
  } haz_source_e;

  localparam int unsigned SOURCES = 8;

  // Ops stay in the pipeline this many cycles after stage H (A, B and C)
  localparam int unsigned PIPE_STAGES = 3;

  // Page-buffer requests that name a frame
  typedef struct packed {
    page_t  page;
    frame_t frame;
  } haz_frame_op_t;

  // Victim offer from the page buffer: evict a dirty frame or drop a clean one
  typedef enum logic {
    VICTIM_DROP  = 1'b0,
    VICTIM_EVICT = 1'b1
  } haz_victim_e;

  typedef struct packed {
    haz_victim_e kind;
    page_t page;
    frame_t frame;
  } haz_victim_t;

  // Poison request from the error path, with the reader that failed
  typedef struct packed {
    page_t page;
    sub_t sub;
    stripe_addr_t start_stripe;
    logic reader_valid;
    reader_t reader;
  } haz_poison_req_t;

  // Resolution of a placed read or scrub step. Stored is set when it will
  // read a slab and so registers in the current epoch.
  typedef struct packed {
    reader_t reader;
    logic stored;
  } haz_resolve_t;

  // Stage A, read lane (to rga_pbuf and rga_map)
  typedef struct packed {
    page_t page;
    line_t line;
    read_tag_t tag;
  } haz_read_t;

  // Stage A, op lane (to rga_pbuf and rga_map)
  typedef struct packed {
    haz_op_e kind;
    page_t page;
    line_t line;
    write_tag_t write_tag;
    line_mask_t strb;
    frame_t frame;
    map_entry_t entry;
    sub_t sub;
    stripe_addr_t start_stripe;
  } haz_op_t;

  // Per-page slot state
  typedef struct packed {
    page_t page;
    unresolved_t [GENERATIONS-1:0] unresolved;
    parked_t parked;
    logic generation;
    logic evict;
    logic barrier;
    logic hold;
    logic drain;
    logic no_evict;
  } haz_slot_t;

  // Flag changes of the slot that this cycle's op updates
  typedef struct packed {
    logic set_evict;
    logic clear_evict;
    logic flip;
    logic set_drain;
    logic clear_barrier;
    logic set_hold;
    logic clear_hold;
    logic set_no_evict;
  } haz_slot_change_t;

  // Entry-changing operations wait in one engine each
  typedef struct packed {
    logic valid;
    slot_t slot;
    logic wait_generation;
    logic wait_all;
    evict_commit_t commit;
  } haz_commit_engine_t;

  typedef struct packed {
    logic  valid;
    slot_t slot;
    logic  wait_generation;
    page_t page;
  } haz_zero_engine_t;

  // A poison request found its raw page on the failing slab when convert is
  // set, and its frame reservation still has to run on the op lane
  typedef struct packed {
    logic valid;
    logic issued;
    logic done;
    logic convert;
    slot_t slot;
    logic wait_generation;
    logic epoch_held;
    epoch_t epoch;
    page_t page;
    sub_t sub;
    stripe_addr_t start_stripe;
  } haz_poison_engine_t;

endpackage
