// Compression path cluster: buffer sizes and the types passed between its glue blocks
package rga_top_compress_pkg;

  import rga_pkg::*;

  // Line-poison masks of pages between the stream adapter and the encoder
  localparam int unsigned POISON_DEPTH = 4;

  // Headers and chunk beats between the encoder and write-side integrity.
  // Integrity pauses a few cycles at every CRC segment end and between pages,
  // and these queues keep the pauses from stalling the encoder's scan.
  localparam int unsigned HEAD_DEPTH = 2;
  localparam int unsigned CHUNK_DEPTH = 8;

  // Pages whose stripes are written but whose commit waits for the last write done
  localparam int unsigned HOLD_DEPTH = 4;
  localparam int unsigned HOLD_INDEX_WIDTH = $clog2(HOLD_DEPTH);

  // Pages of one compressor between the stream job and the commit or withdraw
  localparam int unsigned LANE_PAGES_WIDTH = 5;

  typedef logic [LINES_PER_PAGE-1:0] poison_mask_t;

  // Poisoned lines of one streamed page
  typedef struct packed {
    page_t        page;
    poison_mask_t mask;
  } page_poison_t;

  // One page waiting in the commit hold
  typedef struct packed {
    evict_commit_t commit;
    stripe_addr_t  last_stripe;
  } hold_entry_t;

  function automatic int unsigned index_width(input int unsigned count);
    return (count > 1) ? $clog2(count) : 1;
  endfunction

endpackage
