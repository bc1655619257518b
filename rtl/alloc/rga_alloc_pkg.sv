// Slab allocator types and sizing
package rga_alloc_pkg;

  import rga_pkg::*;

  localparam int unsigned STACK_DEPTH = 8;
  localparam int unsigned NODE_SLABS = 6;
  localparam int unsigned NODE_COUNT_WIDTH = 3;
  localparam int unsigned STACK_INDEX_WIDTH = $clog2(STACK_DEPTH);
  localparam int unsigned STACK_COUNT_WIDTH = $clog2(STACK_DEPTH + 1);
  localparam int unsigned CLASS_SLOTS = 128;
  localparam int unsigned DEFER_DEPTH = 32;
  localparam int unsigned EPOCHS = 1 << EPOCH_WIDTH;
  localparam int unsigned READER_COUNT_WIDTH = 10;
  localparam int unsigned FREE_COUNT_WIDTH = 33;

  typedef logic [STACK_COUNT_WIDTH-1:0] stack_count_t;
  typedef logic [READER_COUNT_WIDTH-1:0] reader_count_t;
  typedef logic [FREE_COUNT_WIDTH-1:0] free_count_t;

  // Free-list node in the first stripe of a listed slab, naming the next
  // node and up to NODE_SLABS more free slabs of its class. The stripe is an
  // inline-ECC codeword, with the check bytes on devices 8 and 9.
  typedef struct packed {
    logic [CODEWORD_CHECK_BYTES*8-1:0] check;
    logic [31:0] magic;
    logic [251:0] reserved;
    logic [NODE_COUNT_WIDTH-1:0] count;
    stripe_addr_t [NODE_SLABS-1:0] slabs;
    logic next_valid;
    stripe_addr_t next;
  } alloc_node_t;

  localparam logic [31:0] NODE_MAGIC = 32'h5341_4c42;

  // A node corrected on refill, or found uncorrectable on its second read
  typedef struct packed {
    logic uncorrectable;
    logic device_valid;
    logic [rga_integ_pkg::DEVICE_WIDTH-1:0] device;
    sub_t sub;
    stripe_addr_t stripe;
  } node_event_t;

  typedef struct packed {
    slab_free_t slab;
    epoch_t epoch;
  } alloc_deferred_t;

  typedef enum logic [4:0] {
    ALLOC_IDLE,
    ALLOC_CHECK,
    ALLOC_PICK,
    ALLOC_GRANT_READ,
    ALLOC_GRANT,
    ALLOC_RELEASE,
    ALLOC_SPILL_POP,
    ALLOC_SPILL_WRITE,
    ALLOC_REFILL_HEAD,
    ALLOC_REFILL_READ,
    ALLOC_REFILL_WAIT,
    ALLOC_REFILL_VERIFY,
    ALLOC_REFILL_FIX,
    ALLOC_REFILL_LINK,
    ALLOC_REFILL_PUSH,
    ALLOC_INIT
  } alloc_state_e;

endpackage
