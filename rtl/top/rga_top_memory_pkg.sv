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

  // Park buffer of a subchannel: the stripes of an LZ4-4K chunk (at most
  // 52) and the jobs of two queued reads
  localparam int unsigned PARK_STRIPES = 64;
  localparam int unsigned PARK_JOBS = 2;

  // Pending CRC logs per subchannel
  localparam int unsigned LOG_DEPTH = 4;

  // Outstanding writes and single-stripe reads per subchannel
  localparam int unsigned PENDING_WIDTH = 8;

  typedef logic [TICKET_WIDTH-1:0] ticket_t;
  typedef logic [TICKETS-1:0] ticket_mask_t;

  // ECC stripes held per subchannel for the correction step
  localparam int unsigned ECC_SINK_DEPTH = 4;

  // Error-path queues: records of corrected jobs with up to four failing
  // segments each, and the ECC-only requests of other jobs
  localparam int unsigned ECC_SEGMENTS = 4;
  localparam int unsigned ECC_RECORD_DEPTH = 8;
  localparam int unsigned ECC_LEGACY_DEPTH = 4;

  typedef struct packed {
    ticket_t ticket;
    stripe_beat_t beat;
  } ecc_sink_entry_t;

  // What a job needs after the dispatcher: the decoder's job and, for a raw
  // job, the page line of its first data byte
  typedef struct packed {
    rga_lzd_pkg::lzd_job_t decode;
    line_t raw_first_line;
  } ticket_entry_t;

endpackage
