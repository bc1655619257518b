// Mode rule check on one encoder, bound at its select stage
// We apply the rule of the Mode selection chapter to the candidate sizes the
// select stage takes in, compare its choice, then follow the page out of the
// encoder and check its header entry and the byte count of every chunk
// against the chosen candidate. Each choice that keeps its slab also becomes
// an M record for the reference checker.
module rga_top_mode_monitor
  import rga_pkg::*;
  import rga_enc_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 top_select_valid,
    input logic                                 top_select_ready,
    input evict_job_t                           top_select_job,
    input logic                                 top_select_zero,
    input line_mask_t                           top_select_poison,
    input chunk_len_t                           top_select_size_4k,
    input chunk_len_t     [CHUNKS_PER_PAGE-1:0] top_select_size_1k,
    input deflate_sizes_t                       deflate_select_sizes,
    input logic           [      CSR_WIDTH-1:0] csr_enc_mu_blk,
    input logic           [      CSR_WIDTH-1:0] csr_enc_mu_huff,
    input logic           [      CSR_WIDTH-1:0] csr_enc_phi,
    input logic           [ SEG_LOG2_WIDTH-1:0] csr_enc_seg_log2,
    input logic                                 csr_enc_deflate_enable,
    input logic                                 select_top_valid,
    input page_choice_t                         select_top_choice,
    input logic                                 enc_integ_commit_valid,
    input logic                                 enc_integ_commit_ready,
    input evict_commit_t                        enc_integ_commit,
    input logic                                 enc_integ_chunk_valid,
    input logic                                 enc_integ_chunk_ready,
    input chunk_beat_t                          enc_integ_chunk
);

  typedef struct {
    longint unsigned page;
    bit zero;
    bit poison;
    longint unsigned lz4_4k;
    longint unsigned lz4_1k[CHUNKS_PER_PAGE];
    bit deflate_valid;
    longint unsigned deflate_4k;
    longint unsigned deflate_1k[CHUNKS_PER_PAGE];
    longint unsigned mu_blk;
    longint unsigned mu_huff;
    longint unsigned phi;
    bit deflate_enable;
    int unsigned seg_log2;
  } candidates_t;

  typedef struct {
    rga_mode_e mode;
    int unsigned seg_log2;
    longint unsigned slab_class;
    longint unsigned sizes[CHUNKS_PER_PAGE];
  } outcome_t;

  candidates_t pending;
  bit pending_valid = 1'b0;
  page_choice_t committed[$];
  page_choice_t current;
  bit current_open = 1'b0;
  int unsigned chunk_index;
  longint unsigned chunk_bytes;
  longint unsigned checked_choices = 0;

  function automatic longint unsigned slab_class_of(longint unsigned expanded);
    longint unsigned codeword_count;
    codeword_count = (expanded + CODEWORD_DATA_BYTES - 1) / CODEWORD_DATA_BYTES;
    return (CODEWORD_DATA_BYTES * codeword_count + STRIPE_BYTES - 1) / STRIPE_BYTES +
        (CODEWORD_CHECK_BYTES * codeword_count + STRIPE_BYTES - 1) / STRIPE_BYTES;
  endfunction

  function automatic int unsigned chunks_of(rga_mode_e mode);
    case (mode)
      MODE_ZERO: return 0;
      MODE_LZ4_4K, MODE_DEFL_4K: return 1;
      default: return CHUNKS_PER_PAGE;
    endcase
  endfunction

  // The rule, from the candidate sizes alone
  function automatic outcome_t rule(candidates_t page);
    outcome_t result;
    longint unsigned lz4_1k_total;
    longint unsigned deflate_1k_total;
    longint unsigned lz_size;
    longint unsigned deflate_size;
    longint unsigned expanded;
    bit four_k;
    bit deflate;
    result.mode = MODE_ZERO;
    result.seg_log2 = 0;
    result.slab_class = 0;
    foreach (result.sizes[c]) result.sizes[c] = 0;
    if (page.poison) begin
      result.mode = MODE_RAW;
      result.slab_class = RAW_CLASS;
      foreach (result.sizes[c]) result.sizes[c] = CHUNK_1K_BYTES;
      return result;
    end
    if (page.zero) return result;
    lz4_1k_total = 0;
    deflate_1k_total = 0;
    foreach (page.lz4_1k[c]) begin
      lz4_1k_total += page.lz4_1k[c];
      deflate_1k_total += page.deflate_1k[c];
    end
    four_k = lz4_1k_total * 256 >= page.mu_blk * page.lz4_4k;
    lz_size = four_k ? page.lz4_4k : lz4_1k_total;
    deflate_size = four_k ? page.deflate_4k : deflate_1k_total;
    deflate = page.deflate_enable && (lz_size * page.phi * page.mu_huff >= deflate_size * 65536);
    result.seg_log2 = four_k ? 2 : page.seg_log2;
    expanded = (deflate ? deflate_size : lz_size) + CRC_BYTES * (1 << result.seg_log2) *
        (four_k ? 1 : CHUNKS_PER_PAGE);
    result.slab_class = slab_class_of(expanded);
    if (result.slab_class >= RAW_CLASS) begin
      result.mode = MODE_RAW;
      result.seg_log2 = page.seg_log2;
      result.slab_class = RAW_CLASS;
      foreach (result.sizes[c]) result.sizes[c] = CHUNK_1K_BYTES;
    end else if (four_k) begin
      result.mode = deflate ? MODE_DEFL_4K : MODE_LZ4_4K;
      result.sizes[0] = deflate ? page.deflate_4k : page.lz4_4k;
    end else begin
      result.mode = deflate ? MODE_DEFL_1K : MODE_LZ4_1K;
      foreach (result.sizes[c]) result.sizes[c] = deflate ? page.deflate_1k[c] : page.lz4_1k[c];
    end
    return result;
  endfunction

  function automatic string record_of(candidates_t page, rga_mode_e mode);
    string text;
    text = $sformatf("M %0h %0d %0d", page.page, mode, page.lz4_4k);
    foreach (page.lz4_1k[c]) text = {text, $sformatf(" %0d", page.lz4_1k[c])};
    text = {text, $sformatf(" %0d", page.deflate_valid ? page.deflate_4k : 0)};
    foreach (page.deflate_1k[c]) begin
      text = {text, $sformatf(" %0d", page.deflate_valid ? page.deflate_1k[c] : 0)};
    end
    return {
      text,
      $sformatf(
          " %0h %0h %0h %0d %0d",
          page.mu_blk,
          page.mu_huff,
          page.phi,
          page.deflate_enable,
          page.seg_log2
      )
    };
  endfunction

  // Candidates as the select stage takes them
  always @(posedge clk) begin
    if (rst_n && top_select_valid && top_select_ready) begin
      pending.page = top_select_job.page;
      pending.zero = top_select_zero;
      pending.poison = (top_select_poison != '0);
      pending.lz4_4k = top_select_size_4k;
      pending.deflate_valid = deflate_select_sizes.valid;
      pending.deflate_4k = deflate_select_sizes.size_4k;
      for (int c = 0; c < CHUNKS_PER_PAGE; c++) begin
        pending.lz4_1k[c] = top_select_size_1k[c];
        pending.deflate_1k[c] = deflate_select_sizes.size_1k[c];
      end
      pending.mu_blk = csr_enc_mu_blk;
      pending.mu_huff = csr_enc_mu_huff;
      pending.phi = csr_enc_phi;
      pending.deflate_enable = csr_enc_deflate_enable;
      pending.seg_log2 = csr_enc_seg_log2;
      pending_valid = 1'b1;
    end
  end

  // Choice against the rule
  always @(posedge clk) begin
    outcome_t expected;
    if (rst_n && select_top_valid) begin
      if (!pending_valid) begin
        $error("mode monitor: a choice with no candidates taken");
      end else begin
        expected = rule(pending);
        if (select_top_choice.mode != expected.mode) begin
          $error("mode monitor: page %0h chose %0d, the rule gives %0d", pending.page,
                 select_top_choice.mode, expected.mode);
        end
        if (select_top_choice.poison != pending.poison) begin
          $error("mode monitor: page %0h poison flag %0b", pending.page, select_top_choice.poison);
        end
        if (expected.mode != MODE_ZERO) begin
          if (select_top_choice.seg_log2 != expected.seg_log2) begin
            $error("mode monitor: page %0h seg_log2 %0d, expected %0d", pending.page,
                   select_top_choice.seg_log2, expected.seg_log2);
          end
          if (!select_top_choice.drop && select_top_choice.slab_class != expected.slab_class) begin
            $error("mode monitor: page %0h class %0d, the formula gives %0d", pending.page,
                   select_top_choice.slab_class, expected.slab_class);
          end
          foreach (expected.sizes[c]) begin
            if (select_top_choice.chunk_len[c] != expected.sizes[c]) begin
              $error("mode monitor: page %0h chunk %0d length %0d, its candidate has %0d",
                     pending.page, c, select_top_choice.chunk_len[c], expected.sizes[c]);
            end
          end
        end
        if (!select_top_choice.drop) begin
          committed.push_back(select_top_choice);
          if (!pending.poison) rga_top_mode_pkg::add_record(record_of(pending, expected.mode));
        end
        checked_choices++;
      end
      pending_valid = 1'b0;
    end
  end

  // Header and chunk bytes against the choice
  always @(posedge clk) begin
    if (rst_n && enc_integ_commit_valid && enc_integ_commit_ready) begin
      if (current_open)
        $error("mode monitor: header of page %0h before the last chunk", enc_integ_commit.page);
      if (committed.size() == 0) begin
        $error("mode monitor: header of page %0h with no choice", enc_integ_commit.page);
      end else begin
        current = committed.pop_front();
        if (enc_integ_commit.entry.mode != current.mode ||
            enc_integ_commit.entry.seg_log2 != current.seg_log2 ||
            enc_integ_commit.entry.slab_class != current.slab_class ||
            enc_integ_commit.entry.sub != current.sub ||
            enc_integ_commit.entry.start_stripe != current.start_stripe ||
            enc_integ_commit.entry.poison != current.poison) begin
          $error("mode monitor: page %0h header entry differs from its choice",
                 enc_integ_commit.page);
        end
        for (int c = 0; c < CHUNKS_PER_PAGE; c++) begin
          if (c < chunks_of(
                  current.mode
              ) && enc_integ_commit.entry.chunk_len[c] != current.chunk_len[c]) begin
            $error("mode monitor: page %0h header chunk %0d length %0d, chosen %0d",
                   enc_integ_commit.page, c, enc_integ_commit.entry.chunk_len[c],
                   current.chunk_len[c]);
          end
        end
        current_open = (chunks_of(current.mode) != 0);
        chunk_index  = 0;
        chunk_bytes  = 0;
      end
    end
    if (rst_n && enc_integ_chunk_valid && enc_integ_chunk_ready) begin
      if (!current_open) begin
        $error("mode monitor: chunk bytes with no page open");
      end else begin
        chunk_bytes += enc_integ_chunk.count;
        if (enc_integ_chunk.chunk_last) begin
          if (chunk_bytes != current.chunk_len[chunk_index]) begin
            $error("mode monitor: chunk %0d of mode %0d has %0d bytes, chosen %0d", chunk_index,
                   current.mode, chunk_bytes, current.chunk_len[chunk_index]);
          end
          if (enc_integ_chunk.page_last != (chunk_index + 1 == chunks_of(current.mode))) begin
            $error("mode monitor: page end after chunk %0d of mode %0d", chunk_index, current.mode);
          end
          chunk_index++;
          chunk_bytes = 0;
          if (enc_integ_chunk.page_last) current_open = 1'b0;
        end
      end
    end
  end

  // Nothing of the pages in flight survives a reset
  always @(negedge rst_n) begin
    pending_valid = 1'b0;
    committed.delete();
    current_open = 1'b0;
    rga_top_mode_pkg::clear_records();
  end

  final begin
    rga_top_mode_pkg::write_records();
  end

endmodule
