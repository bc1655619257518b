// Read-job builder. It turns a map entry and a page line into the stripe
// range of the chunk that holds the line (or, for a host read of a raw page,
// of the one CRC segment that holds it, or for a mask job of the raw page's
// line-poison mask and its CRC), in two registered stages: the byte
// range, then the stripes and the job fields. Fill chunks use the same path
// with the chunk's first line. The acceptance stamp joins one cycle after
// the request because it comes out of a RAM.
module rga_top_front_build
  import rga_pkg::*;
  import rga_lzd_pkg::*;
  import rga_chan_pkg::*;
  import rga_top_pkg::*;
  import rga_top_front_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
    input  logic           src_build_valid,
    input  front_job_src_t src_build,
    input  deadline_t      src_build_stamp,
    output logic           build_job_valid,
    output logic           build_job_fill,
    output top_read_req_t  build_job,
    output logic           build_top_busy
);

  localparam int unsigned QUOTIENT_WIDTH = OFFSET_WIDTH - 4;
  localparam int unsigned RECIPROCAL_80 = 205;
  localparam int unsigned RECIPROCAL_SHIFT = 10;

  typedef logic [OFFSET_WIDTH-1:0] offset_t;
  typedef logic [QUOTIENT_WIDTH-1:0] quotient_t;

  typedef struct packed {
    front_job_src_t src;
    logic raw_line;
    offset_t first;
    offset_t job_bytes;
    chunk_len_t job_len;
    line_t first_line;
    chunk_len_t out_len;
  } stage_1_t;

  // floor(x / 80) as floor(floor(x / 16) * 205 / 1024), exact for x below 16384
  function automatic quotient_t stripe_of(input quotient_t sixteenths);
    logic [QUOTIENT_WIDTH+8-1:0] product;
    product = (QUOTIENT_WIDTH + 8)'(sixteenths) * (QUOTIENT_WIDTH + 8)'(RECIPROCAL_80);
    return quotient_t'(product >> RECIPROCAL_SHIFT);
  endfunction

  logic valid_1_q;
  stage_1_t stage_1;
  stage_1_t stage_1_q;
  top_read_req_t job;

  // Chunk and its byte range in the expanded block
  always_comb begin
    map_entry_t entry;
    logic [6:0] crc_bytes;
    logic [CHUNK_LEN_WIDTH-1:0] segment_bytes;
    logic [1:0] segment;
    logic [1:0] chunk;
    offset_t prefix;
    offset_t segment_offset;

    entry = src_build.entry;
    crc_bytes = 7'(CRC_BYTES) << entry.seg_log2;
    segment_bytes = chunk_len_t'(CHUNK_1K_BYTES) >> entry.seg_log2;
    case (entry.seg_log2)
      2'd2: segment = src_build.line[3:2];
      2'd1: segment = {1'b0, src_build.line[3]};
      default: segment = 2'd0;
    endcase
    chunk = mode_4k(entry.mode) ? 2'd0 : src_build.line[5:4];

    stage_1 = '0;
    stage_1.src = src_build;
    stage_1.raw_line = !src_build.fill && (entry.mode == MODE_RAW);
    prefix = ((chunk > 2'd0) ? offset_t'(entry.chunk_len[0]) : '0) +
        ((chunk > 2'd1) ? offset_t'(entry.chunk_len[1]) : '0) +
        ((chunk > 2'd2) ? offset_t'(entry.chunk_len[2]) : '0) +
        offset_t'(chunk) * offset_t'(crc_bytes);
    segment_offset = offset_t'(segment) * (offset_t'(segment_bytes) + offset_t'(CRC_BYTES));
    stage_1.first = prefix + (stage_1.raw_line ? segment_offset : '0);

    if (src_build.mask) begin
      stage_1.raw_line   = 1'b0;
      stage_1.first      = offset_t'(MASK_OFFSET);
      stage_1.job_len    = chunk_len_t'(MASK_BYTES);
      stage_1.job_bytes  = offset_t'(MASK_BYTES + CRC_BYTES);
      stage_1.out_len    = chunk_len_t'(MASK_BYTES);
      stage_1.first_line = '0;
    end else if (stage_1.raw_line) begin
      stage_1.job_len   = segment_bytes;
      stage_1.job_bytes = offset_t'(segment_bytes) + offset_t'(CRC_BYTES);
      stage_1.out_len   = segment_bytes;
      case (entry.seg_log2)
        2'd2: stage_1.first_line = {chunk, src_build.line[3:2], 2'b00};
        2'd1: stage_1.first_line = {chunk, src_build.line[3], 3'b000};
        default: stage_1.first_line = {chunk, 4'b0000};
      endcase
    end else begin
      stage_1.job_len = entry.chunk_len[chunk];
      stage_1.job_bytes = offset_t'(entry.chunk_len[chunk]) + offset_t'(crc_bytes);
      stage_1.out_len = mode_4k(entry.mode) ? chunk_len_t'(PAGE_BYTES) :
          chunk_len_t'(CHUNK_1K_BYTES);
      stage_1.first_line = {chunk, 4'b0000};
    end
  end

  // Stripe range and job fields
  always_comb begin
    map_entry_t entry;
    offset_t last;
    quotient_t first_stripe;
    quotient_t last_stripe;
    offset_t stripe_base;
    deadline_t stamp;

    entry = stage_1_q.src.entry;
    stamp = src_build_stamp;
    last = stage_1_q.first + stage_1_q.job_bytes - offset_t'(1);
    first_stripe = stripe_of(stage_1_q.first[OFFSET_WIDTH-1:4]);
    last_stripe = stripe_of(last[OFFSET_WIDTH-1:4]);
    stripe_base = offset_t'(first_stripe) * offset_t'(STRIPE_BYTES);

    job = '0;
    job.disp.job.kind = stage_1_q.src.fill ? JOB_FILL : JOB_HOST_READ;
    job.disp.job.tag = stage_1_q.src.fill ? read_tag_t'(stage_1_q.src.frame) : stage_1_q.src.tag;
    job.disp.job.decoder_deflate = (entry.mode == MODE_DEFL_4K) || (entry.mode == MODE_DEFL_1K);
    job.disp.job.first_stripe = entry.start_stripe + stripe_addr_t'(first_stripe);
    job.disp.job.stripe_count = SLAB_CLASS_WIDTH'(last_stripe - first_stripe) +
        SLAB_CLASS_WIDTH'(1);
    job.disp.job.first_offset = 7'(stage_1_q.first - stripe_base);
    job.disp.job.skip_bytes = '0;
    job.disp.job.chunk_len = stage_1_q.job_len;
    job.disp.job.seg_log2 = (stage_1_q.raw_line || stage_1_q.src.mask) ? '0 : entry.seg_log2;
    job.disp.job.seg_first = '0;
    job.disp.job.deadline = stamp;
    job.disp.sub = entry.sub;
    job.disp.mode = entry.mode;
    job.disp.accept_time = stamp;
    job.decode.tag = job.disp.job.tag;
    job.decode.kind = stage_1_q.src.fill ? LZD_FILL : LZD_HOST_READ;
    job.decode.first_line = stage_1_q.first_line;
    job.decode.req_line = stage_1_q.src.mask ? '0 : stage_1_q.src.line;
    job.decode.chunk_len = stage_1_q.out_len;
    job.decode.frame = stage_1_q.src.frame;
    job.slab.start_stripe = entry.start_stripe;
    job.slab.slab_class = entry.slab_class;
  end

  assign build_top_busy = valid_1_q || build_job_valid;

  // Stage registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_1_q <= 1'b0;
      build_job_valid <= 1'b0;
    end else begin
      valid_1_q <= src_build_valid;
      build_job_valid <= valid_1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (src_build_valid) begin
      stage_1_q <= stage_1;
    end
    if (valid_1_q) begin
      build_job <= job;
      build_job_fill <= stage_1_q.src.fill;
    end
  end

endmodule
