// Integrity unit types: write-side sideband, codeword and read-side reports
package rga_integ_pkg;

  import rga_pkg::*;

  localparam logic [31:0] CRC_INIT = 32'hffff_ffff;
  localparam logic [31:0] CRC_FINAL_XOR = 32'hffff_ffff;

  // Write side
  localparam int unsigned CHUNK_BEAT_BYTES = 16;
  localparam int unsigned CHUNK_BEAT_BITS = CHUNK_BEAT_BYTES * 8;
  localparam int unsigned CHUNK_COUNT_WIDTH = 5;
  localparam int unsigned POISON_MASK_BYTES = 8;
  localparam int unsigned CODEWORD_BITS = CODEWORD_DATA_BYTES * 8;
  localparam int unsigned CHECK_BITS = CODEWORD_CHECK_BYTES * 8;
  localparam int unsigned CODEWORD_INDEX_WIDTH = 7;
  localparam int unsigned CODEWORDS_PER_ECC_STRIPE = STRIPE_BYTES / CODEWORD_CHECK_BYTES;
  localparam int unsigned EXPANDED_LEN_WIDTH = 15;
  localparam int unsigned MAX_CODEWORDS = 65;

  // Line-poison mask of a raw page, sent beside the commit header
  typedef struct packed {
    logic mask_valid;
    logic [LINES_PER_PAGE-1:0] mask;
  } wr_poison_t;

  typedef struct packed {
    sub_t sub;
    stripe_addr_t start_stripe;
    slab_class_t data_stripes;
    logic first;
    logic last;
  } codeword_side_t;

  typedef struct packed {
    sub_t sub;
    stripe_write_t write;
  } wr_stripe_t;

  // Read side
  localparam int unsigned STRIPE_LANE_WIDTH = 7;
  localparam int unsigned RD_BEAT_CREDITS = 6;
  localparam int unsigned RD_REPORT_DEPTH = 4;
  localparam int unsigned RD_ECC_DEPTH = 8;
  localparam int unsigned RD_VERDICT_DEPTH = 8;
  localparam int unsigned RD_PACK_BYTES = DEC_BUS_BYTES + STRIPE_BYTES;
  localparam int unsigned RD_PACK_FILL_WIDTH = 8;
  localparam int unsigned RD_SPLIT_DEPTH = 2;
  localparam int unsigned SEG_INDEX_WIDTH = 2;

  typedef logic [SEG_INDEX_WIDTH-1:0] seg_index_t;
  typedef logic [STRIPE_LANE_WIDTH-1:0] stripe_lane_t;

  // Slab of a read job, from its map entry
  typedef struct packed {
    stripe_addr_t start_stripe;
    slab_class_t  slab_class;
  } rd_slab_t;

  // How a job is checked: a first pass that the error path may correct, or
  // the resend of a corrected job, whose verdicts are final
  typedef struct packed {
    logic correct;
    logic resend;
  } rd_pass_t;

  // One ECC-fetch request per failing segment. The segment's stored bytes
  // (data and CRC) start at lane seg_lane of stripe seg_stripe.
  typedef struct packed {
    job_kind_e kind;
    read_tag_t tag;
    seg_index_t seg;
    stripe_addr_t seg_stripe;
    stripe_lane_t seg_lane;
    chunk_len_t seg_bytes;
    stripe_addr_t first_stripe;
    rd_slab_t slab;
    logic correct;
    read_job_t job;
  } ecc_fetch_t;

  // End of a job's stored bytes: its last unit starts at lane end_lane of
  // stripe end_stripe and holds end_bytes bytes
  typedef struct packed {
    job_kind_e kind;
    read_tag_t tag;
    logic error;
    rd_pass_t pass;
    stripe_addr_t end_stripe;
    stripe_lane_t end_lane;
    chunk_len_t end_bytes;
  } rd_status_t;

  // Error events of the read side, with the log kind of the error log.
  // A retry is counted and not logged.
  localparam logic [3:0] ERR_EVENT_CRC = 4'd1;
  localparam logic [3:0] ERR_EVENT_CORRECTED = 4'd2;
  localparam logic [3:0] ERR_EVENT_UNCORRECTABLE = 4'd3;
  localparam logic [3:0] ERR_EVENT_RETRY = 4'd15;
  localparam logic [3:0] ERR_DEVICE_NONE = 4'd15;

  typedef struct packed {
    job_kind_e kind;
    sub_t sub;
    stripe_addr_t stripe;
    seg_index_t seg;
    logic [3:0] event_kind;
    logic [3:0] device;
    logic [6:0] codewords;
  } crc_log_t;

  // Poison request of a job that stayed uncorrectable after its retry,
  // named by its memory-side ticket and its slab. read is set for a host
  // read, whose request is held until the hazard table has taken it.
  typedef struct packed {
    logic read;
    read_tag_t tag;
    stripe_addr_t start_stripe;
  } ecc_poison_t;

  // Where a job's decoder output goes, carried beside beats and verdicts
  typedef struct packed {
    decoder_t decoder;
    logic deflate;
    read_tag_t tag;
  } rd_route_t;

  // Unit bookkeeping that travels with a CRC check through its pipeline
  typedef struct packed {
    job_kind_e kind;
    read_tag_t tag;
    seg_index_t seg;
    stripe_addr_t seg_stripe;
    stripe_lane_t seg_lane;
    chunk_len_t seg_bytes;
    stripe_addr_t first_stripe;
    rd_slab_t slab;
    chunk_len_t data_end;
    logic job_parity;
    logic job_last;
    rd_route_t route;
    rd_pass_t pass;
    read_job_t job;
  } unit_meta_t;

  typedef struct packed {
    seg_index_t seg;
    logic pass;
    logic correcting;
    chunk_len_t data_end;
    logic job_parity;
    rd_route_t route;
  } verdict_entry_t;

  // Job with its segment size and the data bytes from its first segment on
  typedef struct packed {
    read_job_t  job;
    rd_slab_t   slab;
    rd_pass_t   pass;
    chunk_len_t seg_size;
    chunk_len_t chunk_rest;
  } rd_job_prep_t;

  // Data part of one unit piece, still at its stripe lanes
  typedef struct packed {
    logic [STRIPE_LANE_WIDTH-1:0] lo;
    logic [STRIPE_LANE_WIDTH-1:0] count;
    seg_index_t seg;
    logic seg_end;
    logic chunk_end;
  } rd_part_t;

  // One splitter cycle for the decoder packer: the current unit's bytes in
  // the stripe, then the start of the next unit when the current one ends
  typedef struct packed {
    stripe_data_t data;
    rd_part_t first;
    rd_part_t second;
    rd_route_t route;
  } rd_split_t;

  // RS decoder
  localparam int unsigned RS_SYMBOLS = CODEWORD_DATA_BYTES + CODEWORD_CHECK_BYTES;
  localparam int unsigned RS_ROOTS = CODEWORD_CHECK_BYTES;
  localparam int unsigned RS_LOCATOR_TERMS = RS_ROOTS + 1;
  localparam int unsigned RS_BLIND_LIMIT = RS_ROOTS / 2;
  localparam int unsigned RS_GROUP_WIDTH = 3;
  localparam int unsigned RS_COUNT_WIDTH = 5;
  localparam int unsigned DEVICE_WIDTH = 4;
  localparam int unsigned RS_BM_STAGES = 8;

  typedef logic [7:0] gf_t;

  typedef enum logic [1:0] {
    RS_CLEAN         = 2'd0,
    RS_CORRECTED     = 2'd1,
    RS_UNCORRECTABLE = 2'd2
  } rs_status_e;

  // Inversionless Berlekamp-Massey state; delta and theta hold the running
  // products of the locators with the syndromes, shifted to the current step
  typedef struct packed {
    gf_t [RS_LOCATOR_TERMS-1:0] locator;
    gf_t [RS_LOCATOR_TERMS-1:0] previous;
    gf_t [RS_ROOTS-1:0] delta;
    gf_t [RS_ROOTS-1:0] theta;
    gf_t gamma;
    logic [RS_COUNT_WIDTH-1:0] length;
  } rs_bm_state_t;

  typedef struct packed {
    logic erase;
    logic [DEVICE_WIDTH-1:0] device;
    logic [RS_GROUP_WIDTH-1:0] group;
    logic clean;
    logic [RS_COUNT_WIDTH-1:0] erased;
    gf_t [RS_ROOTS-1:0] syndrome;
    logic [RS_SYMBOLS*8-1:0] codeword;
  } rs_carry_t;

  // Shared decoder requests and results. The tag is the requester's own and
  // comes back with the result.
  localparam int unsigned RS_TAG_WIDTH = 12;
  localparam int unsigned RS_PASS_CODEWORDS = 16;

  // Requesters after the subchannels: map-table check, free-list node check
  // and patrol scrub
  localparam int unsigned RS_USERS_EXTRA = 3;
  localparam int unsigned RS_USER_MAP = 0;
  localparam int unsigned RS_USER_NODE = 1;
  localparam int unsigned RS_USER_SCRUB = 2;

  typedef logic [RS_TAG_WIDTH-1:0] rs_tag_t;

  typedef struct packed {
    logic [RS_SYMBOLS*8-1:0] codeword;
    logic [RS_GROUP_WIDTH-1:0] group;
    logic erase;
    logic [DEVICE_WIDTH-1:0] device;
    rs_tag_t tag;
  } rs_request_t;

  typedef struct packed {
    logic [CODEWORD_BITS-1:0] data;
    rs_status_e status;
    logic [RS_COUNT_WIDTH-1:0] count;
    logic device_valid;
    logic [DEVICE_WIDTH-1:0] device;
    rs_tag_t tag;
  } rs_result_t;

  // Segment correction. A run of failing segments, from the first one's
  // first stored byte to the end of a 4 KB chunk (4,112 stored bytes
  // starting anywhere in a codeword), spans at most 66 codewords.
  localparam int unsigned FIX_MAX_CODEWORDS = 66;
  localparam int unsigned FIX_RAM_DEPTH = 128;
  localparam int unsigned FIX_INDEX_WIDTH = 7;
  localparam int unsigned FIX_UNITS = 4;
  localparam int unsigned CODEWORD_LANE_WIDTH = 6;
  localparam logic [DEVICE_WIDTH-1:0] DEVICE_SPREAD = 4'd15;

  typedef logic [FIX_INDEX_WIDTH-1:0] fix_index_t;
  typedef logic [SEG_INDEX_WIDTH-1:0] fix_unit_t;

  // Codewords of a run of consecutive segments, codeword 0 in group `group`.
  // The first segment's stored bytes start at seg_lane, and segment k of the
  // run holds unit_bytes[k] stored bytes (data and CRC). With preview set,
  // the first device hypothesis is streamed ahead of the rechecks.
  typedef struct packed {
    fix_index_t codewords;
    logic [CODEWORD_LANE_WIDTH-1:0] seg_lane;
    fix_unit_t last_unit;
    chunk_len_t [FIX_UNITS-1:0] unit_bytes;
    logic [RS_GROUP_WIDTH-1:0] group;
    logic erase_valid;
    logic [DEVICE_WIDTH-1:0] erase_device;
    logic preview;
  } fix_req_t;

  // Codewords in order, with the bytes of every segment that was corrected
  // and the stored bytes elsewhere, or one beat saying no segment was
  // corrected. unit_ok names the corrected segments of the run. Preview
  // beats come first and carry the first hypothesis for every segment, and
  // kept on the result beats says that the result equals the preview.
  typedef struct packed {
    logic preview;
    logic kept;
    logic corrected;
    logic [FIX_UNITS-1:0] unit_ok;
    logic [DEVICE_WIDTH-1:0] device;
    fix_index_t fixed_codewords;
    logic [CODEWORD_BITS-1:0] data;
    logic last;
  } fix_beat_t;

  // GF(2^8) product: carry-less multiply, then the generated reduction
  function automatic gf_t gf_mul(input gf_t left, input gf_t right);
    logic [14:0] convolution;
    gf_t product;
    convolution = '0;
    for (int index = 0; index < 8; index++) begin
      convolution = convolution ^ ((15'(left) << index) & {15{right[index]}});
    end
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      product[bit_index] = ^(convolution & rga_integ_table_pkg::GF_REDUCE[bit_index]);
    end
    return product;
  endfunction

endpackage
