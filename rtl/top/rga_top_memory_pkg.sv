// Memory-side cluster types: job tickets, line sources, the raw-job marker and ECC stripes
package rga_top_memory_pkg;

  import rga_pkg::*;

  // Jobs in flight between the front end and the line outputs
  localparam int unsigned TICKETS = 64;
  localparam int unsigned TICKET_WIDTH = $clog2(TICKETS);

  // Raw jobs take no decoder. The dispatcher passes a raw job's decoder
  // field through untouched, so this value marks it on the way back.
  localparam decoder_t RAW_DECODER = '1;

  // Line store of a raw builder, one CRC segment of a raw chunk at most
  localparam int unsigned RAW_LINES = CHUNK_1K_BYTES / LINE_BYTES;
  localparam int unsigned RAW_LINE_WIDTH = $clog2(RAW_LINES);

  // Park buffer of a subchannel: up to four queued LZ4 jobs, each with room
  // for the largest LZ4-4K chunk (52 data stripes)
  localparam int unsigned PARK_JOBS = 4;
  localparam int unsigned PARK_JOB_STRIPES = 52;
  localparam int unsigned PARK_STRIPES = PARK_JOBS * PARK_JOB_STRIPES;

  // Beat queue of a Deflate slot. It takes a whole chunk's first pass (at
  // most 68 beats of a 4 KiB chunk) at the integrity unit's rate while the
  // lane still decodes, and the verdicts of that pass and of its resend.
  localparam int unsigned DEFLATE_BEAT_DEPTH = 80;
  localparam int unsigned DEFLATE_VERDICT_DEPTH = 8;

  // Beat queue of an LZ4 slot, sized the same way: a whole LZ4-4K chunk (at
  // most 52 stripes, 69 beats) leaves integrity at stripe rate, and the
  // verdicts of its first pass and of its resend wait behind their beats
  localparam int unsigned LZ4_BEAT_DEPTH = 80;
  localparam int unsigned LZ4_VERDICT_DEPTH = 8;

  // Pending CRC logs per subchannel
  localparam int unsigned LOG_DEPTH = 4;

  // Outstanding writes and single-stripe reads per subchannel
  localparam int unsigned PENDING_WIDTH = 8;

  typedef logic [TICKET_WIDTH-1:0] ticket_t;
  typedef logic [TICKETS-1:0] ticket_mask_t;

  // ECC stripes held per subchannel for the correction step
  localparam int unsigned ECC_SINK_DEPTH = 4;

  // Jobs a raw builder holds
  localparam int unsigned RAW_JOBS = 2;

  // Error-path queues: records of corrected jobs with up to four failing
  // segments each, and the ECC-only requests of other jobs. A failing job
  // keeps its decoder or raw slot until it is resent, so a subchannel has at
  // most one failing job per decoder slot and raw slot. The queue holds all
  // of them but the record being collected and the engine's, because a full
  // queue stops integrity's job reports and with them the resend.
  localparam int unsigned ECC_SEGMENTS = 4;
  localparam int unsigned ECC_FAILING_JOBS = CFG_DEFAULT.lz4_decoders +
      CFG_DEFAULT.deflate_decoders * CFG_DEFAULT.deflate_lanes + RAW_JOBS;
  localparam int unsigned ECC_RECORD_DEPTH = (ECC_FAILING_JOBS > 10) ? ECC_FAILING_JOBS - 2 : 8;
  localparam int unsigned ECC_LEGACY_DEPTH = 4;

  typedef struct packed {
    ticket_t ticket;
    stripe_beat_t beat;
  } ecc_sink_entry_t;

  // Error-path positions: codeword words of a slab, stripes from its start
  // and ECC stripes of its ECC region
  localparam int unsigned ECC_WORD_WIDTH = 7;
  localparam int unsigned ECC_STRIPE_INDEX_WIDTH = 7;
  localparam int unsigned ECC_INDEX_WIDTH = 4;

  typedef logic [rga_integ_pkg::EXPANDED_LEN_WIDTH-1:0] ecc_expanded_t;
  typedef logic [ECC_WORD_WIDTH-1:0] ecc_word_t;
  typedef logic [ECC_STRIPE_INDEX_WIDTH-1:0] ecc_stripe_index_t;
  typedef logic [ECC_INDEX_WIDTH-1:0] ecc_index_t;

  // One failing segment: its codewords and where its stored bytes start
  typedef struct packed {
    rga_integ_pkg::seg_index_t seg;
    ecc_word_t first;
    ecc_word_t last;
    logic [rga_integ_pkg::CODEWORD_LANE_WIDTH-1:0] lane;
    chunk_len_t bytes;
    ecc_stripe_index_t stripe;
    rga_integ_pkg::stripe_lane_t stripe_lane;
  } ecc_seg_t;

  // One job to correct and resend
  typedef struct packed {
    read_job_t job;
    rga_integ_pkg::rd_slab_t slab;
    rga_integ_pkg::seg_index_t last_seg;
    ecc_seg_t [ECC_SEGMENTS-1:0] segs;
    ecc_expanded_t end_offset;
  } ecc_record_t;

  // A request sent to the scheduler, for sorting its stripes
  typedef struct packed {
    logic legacy;
    logic data;
    ecc_stripe_index_t data_first;
    ecc_stripe_index_t data_count;
    ecc_index_t ecc_first;
    ecc_word_t word_first;
    ecc_word_t word_last;
    logic gather;
    logic progress;
  } ecc_order_t;

  // Division by five as a reciprocal multiply, exact below 1024
  localparam int unsigned ECC_RECIPROCAL_5 = 205;
  localparam int unsigned ECC_RECIPROCAL_SHIFT = 10;

  function automatic slab_class_t ecc_fifth_of(input logic [9:0] value);
    logic [17:0] product;
    product = 18'(value) * 18'(ECC_RECIPROCAL_5);
    return slab_class_t'(product >> ECC_RECIPROCAL_SHIFT);
  endfunction

  // Expanded offset of a stripe lane in its slab
  function automatic ecc_expanded_t ecc_offset_of(
      input ecc_stripe_index_t stripe, input ecc_stripe_index_t start, input ecc_expanded_t lane);
    ecc_stripe_index_t delta;
    delta = stripe - start;
    return (ecc_expanded_t'(delta) << 6) + (ecc_expanded_t'(delta) << 4) + lane;
  endfunction

  // What a job needs after the dispatcher: the decoder's job and, for a raw
  // job, the page line of its first data byte
  typedef struct packed {
    rga_lzd_pkg::lzd_job_t decode;
    line_t raw_first_line;
  } ticket_entry_t;

endpackage
