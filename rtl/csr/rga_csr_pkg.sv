// Register block types: configuration outputs, unit strobes and commands
package rga_csr_pkg;

  import rga_pkg::*;

  localparam int unsigned MAX_SUBCHANNELS = 8;
  localparam int unsigned MODES = 6;
  localparam int unsigned MODE_INDEX_WIDTH = 3;
  localparam int unsigned LOG_ENTRIES = 4;
  localparam int unsigned ERR_COUNTERS = 9;
  localparam int unsigned INT_EVENTS = 5;
  localparam int unsigned INCR_WIDTH = 4;
  localparam int unsigned REG_WIDTH = 32;
  localparam int unsigned WIDE_COUNT_WIDTH = 48;
  localparam int unsigned WIDE_HIGH_WIDTH = WIDE_COUNT_WIDTH - REG_WIDTH;
  localparam int unsigned ENTRY_BYTES_WIDTH = CHUNK_LEN_WIDTH + 2;
  localparam int unsigned DEVICE_WIDTH = 4;
  localparam int unsigned CMD_BITS = 4;

  // Identification
  localparam logic [15:0] ID_MAGIC = 16'h5247;
  localparam logic [15:0] ID_VERSION = 16'h0100;

  // Reset values of the control registers
  localparam logic [15:0] MU_BLK_RESET = 16'h0140;
  localparam logic [15:0] MU_HUFF_RESET = 16'h0100;
  localparam logic [7:0] PHI_RESET = 8'h40;
  localparam logic [1:0] SEG_LOG2_RESET = 2'd2;
  localparam logic [1:0] SEG_LOG2_RESERVED = 2'd3;
  localparam logic [3:0] DEVICE_LAST = 4'd9;
  localparam int unsigned DRAM_LATENCY_WIDTH = 12;
  localparam logic [DRAM_LATENCY_WIDTH-1:0] DRAM_LATENCY_RESET = 12'd64;

  // Interrupt event bits
  typedef enum logic [2:0] {
    INT_INIT_DONE           = 3'd0,
    INT_CMD_DONE            = 3'd1,
    INT_CAPACITY_LOW        = 3'd2,
    INT_UNCORRECTABLE       = 3'd3,
    INT_CORRECTED_THRESHOLD = 3'd4
  } csr_int_e;

  // Error counters in register order
  typedef enum logic [3:0] {
    ERR_CRC                  = 4'd0,
    ERR_CORRECTED            = 4'd1,
    ERR_UNCORRECTABLE        = 4'd2,
    ERR_POISONED             = 4'd3,
    ERR_ECC_FETCH            = 4'd4,
    ERR_RETRY                = 4'd5,
    ERR_INLINE_CORRECTED     = 4'd6,
    ERR_INLINE_UNCORRECTABLE = 4'd7,
    ERR_FORMAT               = 4'd8
  } csr_err_e;

  // Commands, one-hot as written to CMD
  typedef enum logic [CMD_BITS-1:0] {
    CMD_NONE       = 4'b0000,
    CMD_INIT       = 4'b0001,
    CMD_FLUSH      = 4'b0010,
    CMD_INVALIDATE = 4'b0100,
    CMD_ZERO_RANGE = 4'b1000
  } csr_cmd_e;

  typedef logic [REG_WIDTH-1:0] reg_t;
  typedef logic [INCR_WIDTH-1:0] csr_incr_t;
  typedef logic [ENTRY_BYTES_WIDTH-1:0] entry_bytes_t;

  typedef struct packed {
    csr_cmd_e kind;
    reg_t zero_start;
    reg_t zero_count;
  } csr_cmd_t;

  typedef struct packed {
    logic valid;
    logic [DEVICE_WIDTH-1:0] device;
  } erased_device_t;

  // Settings for the rest of the block
  typedef struct packed {
    logic deflate_enable;
    logic [SEG_LOG2_WIDTH-1:0] seg_log2;
    logic [15:0] mu_blk;
    logic [15:0] mu_huff;
    logic [7:0] phi;
    logic [15:0] free_frame_low;
    reg_t scrub_interval;
    reg_t host_pages;
    reg_t open_pages;
    reg_t slab_base;
    reg_t capacity_low;
    logic [DRAM_LATENCY_WIDTH-1:0] dram_latency;
    stripe_addr_t [MAX_SUBCHANNELS-1:0] slab_limit;
    erased_device_t [MAX_SUBCHANNELS-1:0] erased_device;
  } csr_cfg_t;

  // One map-entry change and one resolved host read miss
  typedef struct packed {
    logic entry_valid;
    rga_mode_e old_mode;
    entry_bytes_t old_bytes;
    rga_mode_e new_mode;
    entry_bytes_t new_bytes;
    logic read_valid;
    rga_mode_e read_mode;
  } csr_stat_event_t;

  typedef struct packed {
    logic valid;
    logic [1:0] segment;
    job_kind_e source;
    logic [DEVICE_WIDTH-1:0] device;
    sub_t sub;
    logic [3:0] kind;
    stripe_addr_t stripe;
  } csr_log_event_t;

  // Counter increments, each up to 15 in one cycle
  typedef struct packed {
    csr_incr_t crc;
    csr_incr_t corrected;
    csr_incr_t uncorrectable;
    csr_incr_t poisoned;
    csr_incr_t ecc_fetch;
    csr_incr_t retry;
    csr_incr_t inline_corrected;
    csr_incr_t inline_uncorrectable;
    csr_incr_t format;
  } csr_err_incr_t;

  // Everything the units report to the registers in one cycle
  typedef struct packed {
    csr_err_incr_t err;
    csr_stat_event_t stat;
    csr_log_event_t log;
    logic evict_withdrawn;
  } csr_strobe_t;

endpackage
