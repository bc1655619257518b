// Proof harness for one ECC fetch per CRC failure in read-side rga_integ
module rga_formal_integ
  import rga_pkg::*;
  import rga_integ_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         env_job_valid,
    input read_job_t    env_job,
    input rd_slab_t     env_slab,
    input logic         env_beat_valid,
    input stripe_data_t env_beat_data,
    input logic         env_dec_ready,
    input logic         env_ecc_ready,
    input logic         env_status_ready
);

  typedef logic [1:0] beat_count_t;

  localparam int unsigned TOTAL_WIDTH = 9;
  typedef logic [TOTAL_WIDTH-1:0] total_t;

  // Legal jobs
  read_job_t job;
  chunk_len_t seg_size;
  chunk_len_t seg_offset;
  chunk_len_t chunk_rest;
  logic [2:0] unit_count;
  total_t job_bytes;
  beat_count_t job_stripes;

  always_comb begin
    job = env_job;
    job.kind = (env_job.kind == JOB_FILL) ? JOB_FILL : JOB_HOST_READ;
    job.first_stripe = STRIPE_ADDR_WIDTH'(env_job.first_stripe[3:0]);
    job.first_offset = 7'(env_job.first_offset[5:0]);
    job.skip_bytes = CHUNK_LEN_WIDTH'(env_job.skip_bytes[3:0]);
    job.chunk_len = CHUNK_LEN_WIDTH'(env_job.chunk_len[6:0]) + 1'b1;
    job.seg_log2 = (env_job.seg_log2 == 2'd3) ? 2'd2 : env_job.seg_log2;
    job.seg_first = env_job.seg_first & ((CHUNK_LEN_WIDTH'(1) << job.seg_log2) - 1'b1);

    seg_size = (job.chunk_len + ((CHUNK_LEN_WIDTH'(1) << job.seg_log2) - 1'b1)) >> job.seg_log2;
    seg_offset = (job.seg_first[0] ? seg_size : '0) + (job.seg_first[1] ? seg_size << 1 : '0);
    chunk_rest = (seg_offset < job.chunk_len) ? job.chunk_len - seg_offset : '0;
    unit_count = (3'd1 << job.seg_log2) - 3'(job.seg_first[1:0]);
    job_bytes = TOTAL_WIDTH'(job.first_offset) + TOTAL_WIDTH'(job.skip_bytes) +
        TOTAL_WIDTH'(chunk_rest) + TOTAL_WIDTH'(unit_count) * TOTAL_WIDTH'(CRC_BYTES);

    // A job of at most 222 bytes spans one to three stripes
    if (job_bytes <= TOTAL_WIDTH'(STRIPE_BYTES)) begin
      job_stripes = 2'd1;
    end else if (job_bytes <= TOTAL_WIDTH'(2 * STRIPE_BYTES)) begin
      job_stripes = 2'd2;
    end else begin
      job_stripes = 2'd3;
    end
    job.stripe_count = SLAB_CLASS_WIDTH'(job_stripes);
  end

  // Beats of the last accepted job, sent before the next job is offered
  beat_count_t beats_left_q;
  beat_count_t job_beats_q;
  logic job_valid;
  logic job_ready;
  logic beat_valid;
  logic beat_ready;
  stripe_beat_t beat;

  assign job_valid  = env_job_valid && (beats_left_q == '0);
  assign beat_valid = env_beat_valid && (beats_left_q != '0);
  assign beat.data  = env_beat_data;
  assign beat.first = (beats_left_q == job_beats_q);
  assign beat.last  = (beats_left_q == 2'd1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_left_q <= '0;
      job_beats_q  <= '0;
    end else if (job_valid && job_ready) begin
      beats_left_q <= job_stripes;
      job_beats_q  <= job_stripes;
    end else if (beat_valid && beat_ready) begin
      beats_left_q <= beats_left_q - 1'b1;
    end
  end

  // Unit under proof
  logic ecc_valid;
  ecc_fetch_t ecc;
  logic log_valid;
  crc_log_t log;
  logic fetch;

  rga_integ_rd dut (
      .clk(clk),
      .rst_n(rst_n),
      .chan_integ_job_valid(job_valid),
      .chan_integ_job_ready(job_ready),
      .chan_integ_job(job),
      .chan_integ_slab(env_slab),
      .chan_integ_pass('0),
      .chan_integ_beat_valid(beat_valid),
      .chan_integ_beat_ready(beat_ready),
      .chan_integ_beat(beat),
      .integ_chan_credit(),
      .integ_dec_beat_valid(),
      .integ_dec_beat_ready(env_dec_ready),
      .integ_dec_beat(),
      .integ_dec_beat_route(),
      .integ_dec_verdict_valid(),
      .integ_dec_verdict(),
      .integ_dec_verdict_route(),
      .integ_chan_ecc_valid(ecc_valid),
      .integ_chan_ecc_ready(env_ecc_ready),
      .integ_chan_ecc(ecc),
      .integ_dispatch_status_valid(),
      .integ_dispatch_status_ready(env_status_ready),
      .integ_dispatch_status(),
      .integ_csr_log_valid(log_valid),
      .integ_csr_log(log),
      .integ_csr_crc_fail_count()
  );

  assign fetch = ecc_valid && env_ecc_ready;

  rga_integ_rd_fetch_checker fetch_checker (
      .clk(clk),
      .rst_n(rst_n),
      .integ_chan_ecc_valid(ecc_valid),
      .integ_chan_ecc_ready(env_ecc_ready),
      .integ_chan_ecc(ecc),
      .integ_csr_log_valid(log_valid),
      .integ_csr_log(log)
  );

`ifdef FORMAL
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end
`endif

endmodule
