// Mode selection and slab request for one buffered page
// A page's block sizes go through a short sequence of registered steps that apply
// the mode rule (zero, granularity by mu_blk, the Deflate branch by phi and mu_huff,
// raw when the class reaches 65). A stored page then asks rga_alloc for a slab of
// its class, and a refusal turns into a withdraw of the eviction.
module rga_enc_select
  import rga_pkg::*;
  import rga_enc_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 top_select_valid,
    output logic                                 top_select_ready,
    input  evict_job_t                           top_select_job,
    input  logic                                 top_select_zero,
    input  line_mask_t                           top_select_poison,
    input  chunk_len_t                           top_select_size_4k,
    input  chunk_len_t     [CHUNKS_PER_PAGE-1:0] top_select_size_1k,
    input  deflate_sizes_t                       deflate_select_sizes,
    input  logic           [      CSR_WIDTH-1:0] csr_enc_mu_blk,
    input  logic           [      CSR_WIDTH-1:0] csr_enc_mu_huff,
    input  logic           [      CSR_WIDTH-1:0] csr_enc_phi,
    input  logic           [ SEG_LOG2_WIDTH-1:0] csr_enc_seg_log2,
    input  logic                                 csr_enc_deflate_enable,
    output logic                                 enc_alloc_req_valid,
    input  logic                                 enc_alloc_req_ready,
    output slab_req_t                            enc_alloc_req,
    input  logic                                 alloc_enc_grant_valid,
    output logic                                 alloc_enc_grant_ready,
    input  slab_grant_t                          alloc_enc_grant,
    output logic                                 enc_pbuf_withdraw_valid,
    input  logic                                 enc_pbuf_withdraw_ready,
    output evict_job_t                           enc_pbuf_withdraw_job,
    output logic                                 select_top_valid,
    output page_choice_t                         select_top_choice
);

  localparam int unsigned STEP_WIDTH = 3;
  localparam int unsigned STEP_LAST = 7;
  localparam int unsigned BLK_PRODUCT_WIDTH = CSR_WIDTH + CHUNK_LEN_WIDTH;
  localparam int unsigned HUFF_PRODUCT_WIDTH = 2 * CSR_WIDTH;
  localparam int unsigned DEFLATE_PRODUCT_WIDTH = HUFF_PRODUCT_WIDTH + CHUNK_LEN_WIDTH;
  localparam int unsigned HALF_PRODUCT_WIDTH = CSR_WIDTH + CHUNK_LEN_WIDTH;
  localparam int unsigned PART_WIDTH = CSR_WIDTH / 2;
  localparam int unsigned PART_PRODUCT_WIDTH = PART_WIDTH + CHUNK_LEN_WIDTH;
  localparam int unsigned PARTS = HUFF_PRODUCT_WIDTH / PART_WIDTH;
  localparam int unsigned CRC_BYTES_4K = CRC_BYTES * CHUNKS_PER_PAGE;
  localparam int unsigned CODEWORD_SHIFT = $clog2(CODEWORD_DATA_BYTES);

  typedef enum logic [2:0] {
    SELECT_IDLE,
    SELECT_CALC,
    SELECT_REQUEST,
    SELECT_GRANT,
    SELECT_WITHDRAW,
    SELECT_DONE
  } select_state_e;

  select_state_e state_q;
  logic [STEP_WIDTH-1:0] step_q;
  logic calc_done;

  // Captured page and registers
  evict_job_t job_q;
  chunk_len_t size_4k_q;
  chunk_len_t [CHUNKS_PER_PAGE-1:0] size_1k_q;
  deflate_sizes_t deflate_q;
  logic [CSR_WIDTH-1:0] mu_blk_q;
  logic [CSR_WIDTH-1:0] mu_huff_q;
  logic [CSR_WIDTH-1:0] phi_q;
  logic [SEG_LOG2_WIDTH-1:0] seg_log2_q;
  logic deflate_enable_q;

  // Step results
  chunk_len_t sum_1k_q;
  chunk_len_t deflate_sum_1k_q;
  logic [BLK_PRODUCT_WIDTH-1:0] blk_product_q;
  logic [HUFF_PRODUCT_WIDTH-1:0] huff_product_q;
  logic use_4k_q;
  chunk_len_t lz_size_q;
  chunk_len_t deflate_size_q;
  logic [PARTS-1:0][PART_PRODUCT_WIDTH-1:0] lz_huff_part_q;
  logic [HALF_PRODUCT_WIDTH-1:0] lz_huff_low_q;
  logic [HALF_PRODUCT_WIDTH-1:0] lz_huff_high_q;
  logic [DEFLATE_PRODUCT_WIDTH-1:0] lz_huff_product;
  logic use_deflate_q;
  chunk_len_t expanded_q;
  logic [CLASS_CALC_WIDTH-1:0] codewords;
  slab_class_t data_stripes_q;
  slab_class_t ecc_stripes_q;
  slab_class_t candidate_class;
  page_choice_t choice_q;

  assign top_select_ready = (state_q == SELECT_IDLE);
  assign calc_done = (state_q == SELECT_CALC) && (step_q == STEP_WIDTH'(STEP_LAST));

  // Control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SELECT_IDLE;
      step_q  <= '0;
    end else begin
      unique case (state_q)
        SELECT_IDLE: begin
          if (top_select_valid) begin
            if (top_select_poison != '0) begin
              state_q <= SELECT_REQUEST;
            end else begin
              state_q <= top_select_zero ? SELECT_DONE : SELECT_CALC;
            end
            step_q <= '0;
          end
        end
        SELECT_CALC: begin
          step_q <= step_q + 1'b1;
          if (calc_done) begin
            state_q <= SELECT_REQUEST;
          end
        end
        SELECT_REQUEST: begin
          if (enc_alloc_req_ready && alloc_enc_grant_valid) begin
            state_q <= alloc_enc_grant.granted ? SELECT_DONE : SELECT_WITHDRAW;
          end else if (enc_alloc_req_ready) begin
            state_q <= SELECT_GRANT;
          end
        end
        SELECT_GRANT: begin
          if (alloc_enc_grant_valid) begin
            state_q <= alloc_enc_grant.granted ? SELECT_DONE : SELECT_WITHDRAW;
          end
        end
        SELECT_WITHDRAW: begin
          if (enc_pbuf_withdraw_ready) begin
            state_q <= SELECT_DONE;
          end
        end
        SELECT_DONE: begin
          state_q <= SELECT_IDLE;
        end
        default: begin
          state_q <= SELECT_IDLE;
        end
      endcase
    end
  end

  // Page capture
  always_ff @(posedge clk) begin
    if (top_select_valid && top_select_ready) begin
      job_q            <= top_select_job;
      size_4k_q        <= top_select_size_4k;
      size_1k_q        <= top_select_size_1k;
      deflate_q        <= deflate_select_sizes;
      mu_blk_q         <= csr_enc_mu_blk;
      mu_huff_q        <= csr_enc_mu_huff;
      phi_q            <= csr_enc_phi;
      seg_log2_q       <= csr_enc_seg_log2;
      deflate_enable_q <= csr_enc_deflate_enable;
    end
  end

  // Step 0, sums and products
  always_ff @(posedge clk) begin
    if ((state_q == SELECT_CALC) && (step_q == 3'd0)) begin
      sum_1k_q <= size_1k_q[0] + size_1k_q[1] + size_1k_q[2] + size_1k_q[3];
      deflate_sum_1k_q <= deflate_q.size_1k[0] + deflate_q.size_1k[1] +
          deflate_q.size_1k[2] + deflate_q.size_1k[3];
      blk_product_q <= BLK_PRODUCT_WIDTH'(mu_blk_q) * BLK_PRODUCT_WIDTH'(size_4k_q);
      huff_product_q <= HUFF_PRODUCT_WIDTH'(phi_q) * HUFF_PRODUCT_WIDTH'(mu_huff_q);
    end
  end

  // Step 1, 4K granularity when S1 * 256 >= mu_blk * S4
  always_ff @(posedge clk) begin
    if ((state_q == SELECT_CALC) && (step_q == 3'd1)) begin
      use_4k_q <= (BLK_PRODUCT_WIDTH'({sum_1k_q, 8'd0}) >= blk_product_q);
      if (BLK_PRODUCT_WIDTH'({sum_1k_q, 8'd0}) >= blk_product_q) begin
        lz_size_q      <= size_4k_q;
        deflate_size_q <= deflate_q.size_4k;
      end else begin
        lz_size_q      <= sum_1k_q;
        deflate_size_q <= deflate_sum_1k_q;
      end
    end
  end

  // Step 2, L * phi * mu_huff as four byte products
  always_ff @(posedge clk) begin
    if ((state_q == SELECT_CALC) && (step_q == 3'd2)) begin
      for (int part = 0; part < PARTS; part++) begin
        lz_huff_part_q[part] <= PART_PRODUCT_WIDTH'(lz_size_q) *
            PART_PRODUCT_WIDTH'(huff_product_q[PART_WIDTH*part+:PART_WIDTH]);
      end
    end
  end

  // Step 3, byte products into two halves
  always_ff @(posedge clk) begin
    if ((state_q == SELECT_CALC) && (step_q == 3'd3)) begin
      lz_huff_low_q <= HALF_PRODUCT_WIDTH'(lz_huff_part_q[0]) +
          (HALF_PRODUCT_WIDTH'(lz_huff_part_q[1]) << PART_WIDTH);
      lz_huff_high_q <= HALF_PRODUCT_WIDTH'(lz_huff_part_q[2]) +
          (HALF_PRODUCT_WIDTH'(lz_huff_part_q[3]) << PART_WIDTH);
    end
  end

  // Step 4, Deflate when L * phi * mu_huff >= Z * 65536
  assign lz_huff_product = {lz_huff_high_q, 16'd0} + DEFLATE_PRODUCT_WIDTH'(lz_huff_low_q);

  always_ff @(posedge clk) begin
    if ((state_q == SELECT_CALC) && (step_q == 3'd4)) begin
      use_deflate_q <= deflate_enable_q && deflate_q.valid &&
          (lz_huff_product >= DEFLATE_PRODUCT_WIDTH'({deflate_size_q, 16'd0}));
    end
  end

  // Step 5, expanded length with CRCs
  always_ff @(posedge clk) begin
    if ((state_q == SELECT_CALC) && (step_q == 3'd5)) begin
      if (use_4k_q) begin
        expanded_q <= (use_deflate_q ? deflate_size_q : lz_size_q) + CHUNK_LEN_WIDTH'(CRC_BYTES_4K);
      end else begin
        expanded_q <= (use_deflate_q ? deflate_size_q : lz_size_q) +
            (CHUNK_LEN_WIDTH'(CRC_BYTES_4K) << seg_log2_q);
      end
    end
  end

  // Step 6, stripe-count formula
  assign codewords = CLASS_CALC_WIDTH'((expanded_q + CHUNK_LEN_WIDTH'(CODEWORD_DATA_BYTES - 1)) >>
      CODEWORD_SHIFT);

  always_ff @(posedge clk) begin
    if ((state_q == SELECT_CALC) && (step_q == 3'd6)) begin
      data_stripes_q <= data_stripes(codewords);
      ecc_stripes_q  <= ecc_stripes(codewords);
    end
  end

  // Step 7, mode and the raw decision
  assign candidate_class = data_stripes_q + ecc_stripes_q;

  always_ff @(posedge clk) begin
    if (top_select_valid && top_select_ready && (top_select_poison != '0)) begin
      // A frame with poisoned lines skips the rule and goes raw with one segment per chunk
      choice_q <= '{
          drop: 1'b0,
          poison: 1'b1,
          mode: MODE_RAW,
          seg_log2: '0,
          slab_class: SLAB_CLASS_WIDTH'(RAW_CLASS),
          sub: '0,
          start_stripe: '0,
          chunk_len: {CHUNKS_PER_PAGE{CHUNK_LEN_WIDTH'(CHUNK_1K_BYTES)}}
      };
    end else if (top_select_valid && top_select_ready && top_select_zero) begin
      choice_q <= '{mode: MODE_ZERO, default: '0};
    end else if (calc_done) begin
      choice_q.drop <= 1'b0;
      choice_q.poison <= 1'b0;
      choice_q.sub <= '0;
      choice_q.start_stripe <= '0;
      if (candidate_class >= SLAB_CLASS_WIDTH'(RAW_CLASS_LIMIT)) begin
        choice_q.mode       <= MODE_RAW;
        choice_q.seg_log2   <= seg_log2_q;
        choice_q.slab_class <= SLAB_CLASS_WIDTH'(RAW_CLASS);
        choice_q.chunk_len  <= {CHUNKS_PER_PAGE{CHUNK_LEN_WIDTH'(CHUNK_1K_BYTES)}};
      end else if (use_4k_q) begin
        choice_q.mode <= use_deflate_q ? MODE_DEFL_4K : MODE_LZ4_4K;
        choice_q.seg_log2 <= SEG_LOG2_WIDTH'(2);
        choice_q.slab_class <= candidate_class;
        choice_q.chunk_len <= {
          {(CHUNKS_PER_PAGE - 1) {CHUNK_LEN_WIDTH'(0)}},
          use_deflate_q ? deflate_q.size_4k : size_4k_q
        };
      end else begin
        choice_q.mode       <= use_deflate_q ? MODE_DEFL_1K : MODE_LZ4_1K;
        choice_q.seg_log2   <= seg_log2_q;
        choice_q.slab_class <= candidate_class;
        choice_q.chunk_len  <= use_deflate_q ? deflate_q.size_1k : size_1k_q;
      end
    end else if (alloc_enc_grant_valid && alloc_enc_grant_ready) begin
      choice_q.drop <= !alloc_enc_grant.granted;
      choice_q.sub <= alloc_enc_grant.sub;
      choice_q.start_stripe <= alloc_enc_grant.start_stripe;
      choice_q.slab_class   <= alloc_enc_grant.granted ? alloc_enc_grant.slab_class :
          choice_q.slab_class;
    end
  end

  // Allocator, withdraw and result
  assign enc_alloc_req_valid      = (state_q == SELECT_REQUEST);
  assign enc_alloc_req.slab_class = choice_q.slab_class;
  assign enc_alloc_req.page       = job_q.page;
  // The grant is taken in the request state too, so an allocator may complete
  // the request handshake together with its grant.
  assign alloc_enc_grant_ready    = (state_q == SELECT_REQUEST) || (state_q == SELECT_GRANT);
  assign enc_pbuf_withdraw_valid  = (state_q == SELECT_WITHDRAW);
  assign enc_pbuf_withdraw_job    = job_q;
  assign select_top_valid         = (state_q == SELECT_DONE);
  assign select_top_choice        = choice_q;

endmodule
