// Subchannel scheduler types and sizing
package rga_chan_pkg;

  import rga_pkg::*;

  // Return buffer rings, one per read class, sharing the 8-bit tag space.
  // The host slots keep 8 beats in 9 cycles going for round trips up to 144
  // cycles, enough for L = 120 and the return path, and the bulk ring holds
  // a whole 52-stripe fill.
  localparam int unsigned HOST_SLOTS = 128;
  localparam int unsigned BULK_SLOTS = 64;
  localparam int unsigned META_SLOTS = 16;
  localparam int unsigned ERR_SLOTS = 32;
  localparam int unsigned HOST_TAG_BASE = 0;
  localparam int unsigned BULK_TAG_BASE = HOST_TAG_BASE + HOST_SLOTS;
  localparam int unsigned META_TAG_BASE = BULK_TAG_BASE + BULK_SLOTS;
  localparam int unsigned ERR_TAG_BASE = META_TAG_BASE + META_SLOTS;
  localparam int unsigned RING_TAGS = ERR_TAG_BASE + ERR_SLOTS;

  // Jobs tracked per ring
  localparam int unsigned HOST_JOBS = 16;
  localparam int unsigned BULK_JOBS = 8;
  localparam int unsigned META_JOBS = META_SLOTS;
  localparam int unsigned ERR_JOBS = 4;

  // Write queue and drain policy
  localparam int unsigned WQ_DEPTH = 16;
  localparam int unsigned WQ_WATERMARK = 12;
  localparam int unsigned WQ_AGE_LIMIT = 256;
  localparam int unsigned WQ_BATCH = 8;
  localparam int unsigned TIME_WIDTH = 16;

  // Documented write-starvation bound in cycles, checked by the unit test
  localparam int unsigned WQ_WAIT_BOUND = WQ_AGE_LIMIT + 2 * WQ_DEPTH + 8;

  localparam int unsigned STRIPE_COUNT_WIDTH = 7;
  localparam int unsigned CODEWORD_WIDTH = 7;
  localparam int unsigned META_ID_WIDTH = 8;

  typedef logic [STRIPE_COUNT_WIDTH-1:0] stripe_count_t;
  typedef logic [CODEWORD_WIDTH-1:0] codeword_t;
  typedef logic [META_ID_WIDTH-1:0] meta_id_t;
  typedef logic [TIME_WIDTH-1:0] chan_time_t;

  // Error-path request: ECC stripes and/or data stripes of a codeword range
  typedef struct packed {
    job_kind_e kind;
    read_tag_t tag;
    stripe_addr_t start_stripe;
    codeword_t codewords;
    codeword_t codeword_first;
    codeword_t codeword_last;
    logic fetch_data;
    logic fetch_ecc;
  } chan_ecc_req_t;

  // Single-stripe reads of the map walker and the allocator
  typedef struct packed {
    meta_id_t id;
    stripe_addr_t addr;
  } chan_meta_read_t;

  typedef struct packed {
    job_kind_e kind;
    meta_id_t  id;
  } chan_meta_job_t;

  typedef struct packed {
    meta_id_t id;
    stripe_data_t data;
  } chan_meta_rsp_t;

  // A run of consecutive stripes handed to an expander
  typedef struct packed {
    stripe_addr_t first;
    stripe_count_t count;
    logic job_first;
    logic job_last;
  } chan_range_t;

  // Write queue bookkeeping, data lives in RAM
  typedef struct packed {
    job_kind_e kind;
    stripe_addr_t addr;
    logic last;
    chan_time_t stamp;
  } chan_wq_tag_t;

  // Stripe port command as queued in front of the port
  typedef struct packed {
    stripe_cmd_t cmd;
    stripe_data_t wdata;
    job_kind_e kind;
    logic last;
  } chan_cmd_t;

  // Write accepted by the stripe port
  typedef struct packed {
    job_kind_e kind;
    stripe_addr_t addr;
    logic last;
  } chan_write_done_t;

  // Dispatcher
  localparam int unsigned WAIT_SLOTS = 16;
  // A fill queue holds every fill chunk the front end can have out (four
  // fill slots of up to four chunks), so a fill never waits in an input stage
  localparam int unsigned FILL_QUEUE_DEPTH = 16;
  localparam int unsigned FILL_STARVE_CYCLES = 2048;
  localparam int unsigned FILL_SHARE = 8;
  localparam int unsigned DISPATCH_OUT_DEPTH = 2;
  localparam int unsigned IDLE_BOUND_LZ4_1K = 72;
  localparam int unsigned IDLE_BOUND_LZ4_4K = 168;
  localparam int unsigned IDLE_BOUND_DEFL_1K = 720;
  localparam int unsigned IDLE_BOUND_DEFL_4K = 2256;
  localparam int unsigned LATENCY_WIDTH = 12;

  typedef logic [LATENCY_WIDTH-1:0] latency_t;

  // Read job or fill chunk as it reaches the dispatcher
  typedef struct packed {
    read_job_t job;
    sub_t sub;
    rga_mode_e mode;
    deadline_t accept_time;
  } disp_req_t;

  // Waiting job inside a decoder pool; stamp is the deadline of a read
  // and the arrival time of a fill
  typedef struct packed {
    read_job_t job;
    sub_t sub;
    deadline_t stamp;
  } disp_entry_t;

  // Decoder assignment, sent to the crossbar with the job
  typedef struct packed {
    decoder_t decoder;
    sub_t sub;
    read_tag_t tag;
    job_kind_e kind;
  } disp_assign_t;

  // A decoder job's stripe leaving its subchannel scheduler, for the pools'
  // backlog counts
  typedef struct packed {logic deflate;} disp_stripe_t;

  // A pool hands a decoder a job of a subchannel only while fewer stripes
  // of the pool's earlier jobs there have still to leave the scheduler than
  // the port returns in L cycles plus this many, so the job's first stripe
  // comes within about L + 54 cycles
  localparam int unsigned DISPATCH_BACKLOG_STRIPES = 48;
  localparam int unsigned BACKLOG_WIDTH = LATENCY_WIDTH + 1;

  typedef logic [BACKLOG_WIDTH-1:0] backlog_t;

  typedef enum logic {
    ARB_READS = 1'b0,
    ARB_DRAIN = 1'b1
  } chan_arb_state_e;

  // Output to read-side integrity, held for a whole job
  typedef enum logic [1:0] {
    MERGE_IDLE = 2'd0,
    MERGE_HOST = 2'd1,
    MERGE_BULK = 2'd2
  } chan_merge_e;

endpackage
