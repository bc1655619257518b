// Riga-IMC shared parameters, storage formats and unit interfaces
package rga_pkg;

  // Build configuration
  typedef struct packed {
    int unsigned subchannels;
    int unsigned host_addr_width;
    int unsigned page_width;
    int unsigned map_entries;
    int unsigned frames;
    int unsigned compressors;
    int unsigned lz4_decoders;
    int unsigned deflate_decoders;
    int unsigned deflate_lanes;
  } rga_cfg_t;

  localparam rga_cfg_t CFG_LARGE = '{
      subchannels: 8,
      host_addr_width: 40,
      page_width: 28,
      map_entries: 65536,
      frames: 256,
      compressors: 4,
      lz4_decoders: 8,
      deflate_decoders: 4,
      deflate_lanes: 1
  };

  // The Small build gives each Deflate decoder two lanes so that its two
  // decoders keep the loaded-read bound (see the design review table).
  localparam rga_cfg_t CFG_SMALL = '{
      subchannels: 4,
      host_addr_width: 38,
      page_width: 26,
      map_entries: 16384,
      frames: 64,
      compressors: 2,
      lz4_decoders: 4,
      deflate_decoders: 2,
      deflate_lanes: 2
  };

  // Simulation and proof configuration, never shipped
  localparam rga_cfg_t CFG_REDUCED = '{
      subchannels: 2,
      host_addr_width: 24,
      page_width: 12,
      map_entries: 1024,
      frames: 16,
      compressors: 1,
      lz4_decoders: 2,
      deflate_decoders: 1,
      deflate_lanes: 1
  };

`ifdef RGA_BUILD_SMALL
  localparam rga_cfg_t CFG_DEFAULT = CFG_SMALL;
`elsif RGA_BUILD_REDUCED
  localparam rga_cfg_t CFG_DEFAULT = CFG_REDUCED;
`else
  localparam rga_cfg_t CFG_DEFAULT = CFG_LARGE;
`endif

  // Geometry
  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned LINE_BITS = 512;
  localparam int unsigned LINES_PER_PAGE = 64;
  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned CHUNK_1K_BYTES = 1024;
  localparam int unsigned CHUNKS_PER_PAGE = 4;
  localparam int unsigned STRIPE_BYTES = 80;
  localparam int unsigned STRIPE_BITS = 640;
  localparam int unsigned DEVICES = 10;
  localparam int unsigned DEVICE_BYTES = 8;
  localparam int unsigned CODEWORD_DATA_BYTES = 64;
  localparam int unsigned CODEWORD_CHECK_BYTES = 16;
  localparam int unsigned CRC_BYTES = 4;
  localparam int unsigned RAW_CLASS = 65;
  localparam int unsigned RAW_CODEWORDS = 65;
  localparam int unsigned MAP_ENTRY_BYTES = 16;
  localparam int unsigned MAP_ENTRIES_PER_STRIPE = 4;

  // Widths
  localparam int unsigned PAGE_WIDTH = 28;
  localparam int unsigned HOST_ADDR_WIDTH = 40;
  localparam int unsigned LINE_INDEX_WIDTH = 6;
  localparam int unsigned PAGE_OFFSET_WIDTH = 12;
  localparam int unsigned SUB_WIDTH = 3;
  localparam int unsigned STRIPE_ADDR_WIDTH = 32;
  localparam int unsigned SLAB_CLASS_WIDTH = 7;
  localparam int unsigned CHUNK_LEN_WIDTH = 13;
  localparam int unsigned SEG_LOG2_WIDTH = 2;
  localparam int unsigned FRAME_INDEX_WIDTH = 8;
  localparam int unsigned DECODER_INDEX_WIDTH = 4;
  localparam int unsigned DEADLINE_WIDTH = 16;
  localparam int unsigned EPOCH_WIDTH = 4;

  // Host port
  localparam int unsigned AXI_ID_WIDTH = 10;
  localparam int unsigned AXI_DATA_WIDTH = 512;
  localparam int unsigned AXI_STRB_WIDTH = 64;
  localparam int unsigned READ_TRACKERS = 256;
  localparam int unsigned WRITE_TRACKERS = 128;
  localparam int unsigned READ_TAG_WIDTH = 8;
  localparam int unsigned WRITE_TAG_WIDTH = 7;

  // Register port
  localparam int unsigned APB_ADDR_WIDTH = 12;
  localparam int unsigned APB_DATA_WIDTH = 32;

  // Stripe port
  localparam int unsigned STRIPE_TAG_WIDTH = 8;
  localparam int unsigned STRIPE_READS_OUTSTANDING = 256;

  // Map cache
  localparam int unsigned MAP_WAYS = 16;
  localparam int unsigned MAP_MSHRS = 32;

  // LZ4 decoder cycle model and stream shaping
  localparam int unsigned LZD_BYTES_PER_CYCLE = 32;
  localparam int unsigned LZD_SEQUENCES_PER_CYCLE = 4;
  localparam int unsigned LZD_PIPELINE_CYCLES = 10;
  localparam int unsigned SHAPE_SLACK_CYCLES = 4;

  // LZ token limits
  localparam int unsigned MATCH_MIN = 4;
  localparam int unsigned MATCH_MAX = 258;
  localparam int unsigned MATCH_LEN_WIDTH = 9;
  localparam int unsigned MATCH_DIST_WIDTH = 12;
  localparam int unsigned LZ4_LAST_LITERALS = 5;
  localparam int unsigned LZ4_MFLIMIT = 12;
  localparam int unsigned NEAR_WINDOW_BYTES = 256;
  localparam int unsigned LZC_BYTES_PER_CYCLE = 8;
  localparam int unsigned LZC_BEATS_PER_PAGE = 512;

  // Read and write data bus between integrity and decoders
  localparam int unsigned DEC_BUS_BYTES = 64;

  typedef logic [PAGE_WIDTH-1:0] page_t;
  typedef logic [LINE_INDEX_WIDTH-1:0] line_t;
  typedef logic [SUB_WIDTH-1:0] sub_t;
  typedef logic [STRIPE_ADDR_WIDTH-1:0] stripe_addr_t;
  typedef logic [SLAB_CLASS_WIDTH-1:0] slab_class_t;
  typedef logic [CHUNK_LEN_WIDTH-1:0] chunk_len_t;
  typedef logic [FRAME_INDEX_WIDTH-1:0] frame_t;
  typedef logic [READ_TAG_WIDTH-1:0] read_tag_t;
  typedef logic [WRITE_TAG_WIDTH-1:0] write_tag_t;
  typedef logic [STRIPE_TAG_WIDTH-1:0] stripe_tag_t;
  typedef logic [DECODER_INDEX_WIDTH-1:0] decoder_t;
  typedef logic [DEADLINE_WIDTH-1:0] deadline_t;
  typedef logic [EPOCH_WIDTH-1:0] epoch_t;
  typedef logic [STRIPE_BITS-1:0] stripe_data_t;
  typedef logic [LINE_BITS-1:0] line_data_t;
  typedef logic [LINE_BYTES-1:0] line_mask_t;
  typedef logic [AXI_ID_WIDTH-1:0] axi_id_t;

  // Page storage modes
  typedef enum logic [2:0] {
    MODE_ZERO    = 3'd0,
    MODE_RAW     = 3'd1,
    MODE_LZ4_4K  = 3'd2,
    MODE_LZ4_1K  = 3'd3,
    MODE_DEFL_4K = 3'd4,
    MODE_DEFL_1K = 3'd5
  } rga_mode_e;

  // AXI responses
  typedef enum logic [1:0] {
    RESP_OKAY   = 2'b00,
    RESP_EXOKAY = 2'b01,
    RESP_SLVERR = 2'b10,
    RESP_DECERR = 2'b11
  } axi_resp_e;

  // Map entry, stored little-endian in 16 bytes (mode in byte 0, bits 2:0)
  typedef struct packed {
    logic [27:0] reserved;
    chunk_len_t [CHUNKS_PER_PAGE-1:0] chunk_len;
    slab_class_t slab_class;
    stripe_addr_t start_stripe;
    sub_t sub;
    logic poison;
    logic [SEG_LOG2_WIDTH-1:0] seg_log2;
    rga_mode_e mode;
  } map_entry_t;

  // Stripe port
  typedef enum logic {
    STRIPE_READ  = 1'b0,
    STRIPE_WRITE = 1'b1
  } stripe_op_e;

  typedef struct packed {
    stripe_op_e   op;
    stripe_tag_t  tag;
    stripe_addr_t addr;
  } stripe_cmd_t;

  typedef struct packed {
    stripe_tag_t  tag;
    stripe_data_t data;
  } stripe_rsp_t;

  // Internal page operations at the hazard table
  typedef enum logic [3:0] {
    PAGE_OP_READ         = 4'd0,
    PAGE_OP_WRITE        = 4'd1,
    PAGE_OP_EVICT_COMMIT = 4'd2,
    PAGE_OP_FILL_DONE    = 4'd3,
    PAGE_OP_ZERO         = 4'd4,
    PAGE_OP_FLUSH        = 4'd5,
    PAGE_OP_INVALIDATE   = 4'd6,
    PAGE_OP_POISON       = 4'd7,
    PAGE_OP_SCRUB        = 4'd8,
    PAGE_OP_INIT         = 4'd9
  } page_op_e;

  // Stripe-level job kinds in the subchannel queues
  typedef enum logic [3:0] {
    JOB_HOST_READ      = 4'd0,
    JOB_FILL           = 4'd1,
    JOB_MAP_READ       = 4'd2,
    JOB_MAP_WRITE      = 4'd3,
    JOB_ECC_FETCH      = 4'd4,
    JOB_RETRY          = 4'd5,
    JOB_EVICT_WRITE    = 4'd6,
    JOB_FREELIST_READ  = 4'd7,
    JOB_FREELIST_WRITE = 4'd8,
    JOB_SCRUB_READ     = 4'd9,
    JOB_SCRUB_WRITE    = 4'd10
  } job_kind_e;

  // Compressor to encoder: one beat per 8 page bytes, for both streams
  typedef enum logic [1:0] {
    LANE_LITERAL = 2'd0,
    LANE_MATCH   = 2'd1,
    LANE_COVERED = 2'd2
  } lane_kind_e;

  typedef struct packed {
    lane_kind_e kind;
    logic [MATCH_LEN_WIDTH-1:0] match_len;
    logic [MATCH_DIST_WIDTH-1:0] match_dist;
  } lz_lane_t;

  typedef struct packed {
    logic [LZC_BYTES_PER_CYCLE*8-1:0] data;
    lz_lane_t [LZC_BYTES_PER_CYCLE-1:0] lane_4k;
    lz_lane_t [LZC_BYTES_PER_CYCLE-1:0] lane_1k;
    logic [8:0] beat;
    logic last;
  } lz_beat_t;

  // Eviction: frame to compressor, one line per transfer
  typedef struct packed {
    page_t  page;
    frame_t frame;
  } evict_job_t;

  typedef struct packed {
    line_data_t data;
    line_t line;
    logic last;
  } evict_line_t;

  // Encoder to write-side integrity: page header, then chunk bytes
  typedef struct packed {
    page_t page;
    frame_t frame;
    map_entry_t entry;
  } evict_commit_t;

  typedef struct packed {
    logic [127:0] data;
    logic [4:0] count;
    logic chunk_last;
    logic page_last;
  } chunk_beat_t;

  // Write-side integrity to subchannel: one stripe write
  typedef struct packed {
    job_kind_e kind;
    stripe_addr_t addr;
    stripe_data_t data;
    logic last;
  } stripe_write_t;

  // Encoder and allocator: slab request, grant or refusal, deferred free
  typedef struct packed {
    slab_class_t slab_class;
    page_t page;
  } slab_req_t;

  typedef struct packed {
    logic granted;
    sub_t sub;
    stripe_addr_t start_stripe;
    slab_class_t slab_class;
  } slab_grant_t;

  typedef struct packed {
    sub_t sub;
    stripe_addr_t start_stripe;
    slab_class_t slab_class;
  } slab_free_t;

  // Dispatcher to subchannel: one stripe read job
  typedef struct packed {
    job_kind_e kind;
    read_tag_t tag;
    decoder_t decoder;
    logic decoder_deflate;
    // Queued behind its decoder's open job, with room held in the park
    logic queued;
    stripe_addr_t first_stripe;
    logic [SLAB_CLASS_WIDTH-1:0] stripe_count;
    logic [6:0] first_offset;
    chunk_len_t skip_bytes;
    chunk_len_t chunk_len;
    logic [SEG_LOG2_WIDTH-1:0] seg_log2;
    chunk_len_t seg_first;
    deadline_t deadline;
  } read_job_t;

  // Subchannel to read-side integrity: stripes of one job in order
  typedef struct packed {
    stripe_data_t data;
    logic first;
    logic last;
  } stripe_beat_t;

  // Read-side integrity to decoder: aligned chunk bytes
  typedef struct packed {
    logic [DEC_BUS_BYTES*8-1:0] data;
    logic [6:0] count;
    logic [1:0] seg;
    logic seg_last;
    logic chunk_last;
    // First beat of a resend after correction: the bytes restart at the
    // failed segment's first byte and run to the end of the chunk
    logic restart;
  } dec_beat_t;

  // A failed segment under correction is resent and judged again, while a
  // failure without correcting set is final
  typedef struct packed {
    logic [1:0] seg;
    logic pass;
    logic correcting;
  } seg_verdict_t;

  // Decoder to host read-data buffer or page buffer
  typedef struct packed {
    read_tag_t tag;
    line_t line;
    line_data_t data;
    logic error;
  } dec_line_t;

  // Stripe-count formula: data and ECC stripes of m_p codewords
  function automatic logic [SLAB_CLASS_WIDTH-1:0] data_stripes(input logic [6:0] codewords);
    // ceil(64*m/80) = ceil(4*m/5), by reciprocal multiply (m <= 65)
    logic [15:0] product;
    product = ({9'd0, codewords} * 16'd4 + 16'd4) * 16'd205;
    return {1'b0, product[15:10]};
  endfunction

  function automatic logic [SLAB_CLASS_WIDTH-1:0] ecc_stripes(input logic [6:0] codewords);
    // ceil(16*m/80) = ceil(m/5)
    logic [15:0] product;
    product = ({9'd0, codewords} + 16'd4) * 16'd205;
    return {1'b0, product[15:10]};
  endfunction

endpackage
