// Page encoder: token buffers, LZ4 block sizes, mode selection and serialization
// Pages sit in three buffer slots and move through three stages of at most 512
// cycles: receive (tokens, page copy and exact LZ4 block sizes), select (mode rule
// and slab request) and serialize (header, then the chunk bytes of the chosen mode).
// Each stage works on a different slot, so a page can enter every 512 cycles.
module rga_enc
  import rga_pkg::*;
  import rga_enc_pkg::*;
(
    input  logic                                           clk,
    input  logic                                           rst_n,
    // Page job and token beats from rga_lzc
    input  logic                                           lzc_enc_job_valid,
    output logic                                           lzc_enc_job_ready,
    input  evict_job_t                                     lzc_enc_job,
    input  line_mask_t                                     lzc_enc_poison,
    input  logic                                           lzc_enc_beat_valid,
    output logic                                           lzc_enc_beat_ready,
    input  lz_beat_t                                       lzc_enc_beat,
    input  lz_page_end_t                                   lzc_enc_page_end,
    // Deflate histograms of the compressor
    input  logic                                           lzc_enc_hist_done_valid,
    input  rga_lzc_pkg::hist_done_t                        lzc_enc_hist_done,
    output logic                                           enc_lzc_hist_read,
    output rga_lzc_pkg::hist_addr_t                        enc_lzc_hist_addr,
    input  rga_lzc_pkg::hist_counts_t                      lzc_enc_hist_counts,
    output logic                                           enc_lzc_hist_release,
    // Thresholds
    input  logic                      [     CSR_WIDTH-1:0] csr_enc_mu_blk,
    input  logic                      [     CSR_WIDTH-1:0] csr_enc_mu_huff,
    input  logic                      [     CSR_WIDTH-1:0] csr_enc_phi,
    input  logic                      [SEG_LOG2_WIDTH-1:0] csr_enc_seg_log2,
    input  logic                                           csr_enc_deflate_enable,
    // Slab allocation
    output logic                                           enc_alloc_req_valid,
    input  logic                                           enc_alloc_req_ready,
    output slab_req_t                                      enc_alloc_req,
    input  logic                                           alloc_enc_grant_valid,
    output logic                                           alloc_enc_grant_ready,
    input  slab_grant_t                                    alloc_enc_grant,
    // Withdrawn eviction
    output logic                                           enc_pbuf_withdraw_valid,
    input  logic                                           enc_pbuf_withdraw_ready,
    output evict_job_t                                     enc_pbuf_withdraw_job,
    // Page header and chunk bytes to write-side rga_integ
    output logic                                           enc_integ_commit_valid,
    input  logic                                           enc_integ_commit_ready,
    output evict_commit_t                                  enc_integ_commit,
    output line_poison_t                                   enc_integ_poison,
    output logic                                           enc_integ_chunk_valid,
    input  logic                                           enc_integ_chunk_ready,
    output chunk_beat_t                                    enc_integ_chunk
);

  localparam int unsigned DATA_BITS = LZC_BYTES_PER_CYCLE * 8;

  typedef enum logic [1:0] {
    SLOT_FREE,
    SLOT_FULL,
    SLOT_SELECT,
    SLOT_READY
  } slot_state_e;

  // Slot state
  slot_state_e [ENC_SLOTS-1:0] slot_state_q;
  logic [ENC_SLOTS-1:0] slot_sized_q;
  evict_job_t [ENC_SLOTS-1:0] slot_job_q;
  logic [ENC_SLOTS-1:0] slot_zero_q;
  line_mask_t [ENC_SLOTS-1:0] slot_poison_q;
  chunk_len_t [ENC_SLOTS-1:0] slot_size_4k_q;
  chunk_len_t [ENC_SLOTS-1:0][CHUNKS_PER_PAGE-1:0] slot_size_1k_q;
  page_choice_t [ENC_SLOTS-1:0] slot_choice_q;
  logic [ENC_SLOTS-1:0][RING_WIDTH-1:0] slot_ring_q;

  // Receive stage
  logic [SLOT_WIDTH-1:0] fill_slot_q;
  logic [BEAT_WIDTH-1:0] rx_beat_q;
  logic rx_beats_done_q;
  logic rx_job_held_q;
  evict_job_t rx_job_q;
  line_mask_t rx_poison_q;
  logic rx_zero_q;
  logic rx_open;
  logic beat_take;
  logic job_take;
  logic beat_last_take;
  logic rx_complete;
  logic live_q;

  // Inputs stay refused until the first clock after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  assign rx_open = live_q && (slot_state_q[fill_slot_q] == SLOT_FREE);
  assign lzc_enc_beat_ready = rx_open && !rx_beats_done_q;
  assign lzc_enc_job_ready = rx_open && !rx_job_held_q;
  assign beat_take = lzc_enc_beat_valid && lzc_enc_beat_ready;
  assign job_take = lzc_enc_job_valid && lzc_enc_job_ready;
  assign beat_last_take = beat_take && (rx_beat_q == BEAT_WIDTH'(BEATS_PER_PAGE - 1));
  assign rx_complete = (rx_beats_done_q || beat_last_take) && (rx_job_held_q || job_take);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_slot_q     <= '0;
      rx_beat_q       <= '0;
      rx_beats_done_q <= 1'b0;
      rx_job_held_q   <= 1'b0;
    end else begin
      if (beat_take) begin
        rx_beat_q <= rx_beat_q + 1'b1;
      end
      if (rx_complete) begin
        fill_slot_q     <= next_slot(fill_slot_q);
        rx_beats_done_q <= 1'b0;
        rx_job_held_q   <= 1'b0;
      end else begin
        if (beat_last_take) begin
          rx_beats_done_q <= 1'b1;
        end
        if (job_take) begin
          rx_job_held_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job_take) begin
      rx_job_q    <= lzc_enc_job;
      rx_poison_q <= lzc_enc_poison;
    end
    if (beat_last_take) begin
      rx_zero_q <= lzc_enc_page_end.zero_page;
    end
  end

  // Beat register and buffer writes
  logic                      beat_valid_s1;
  logic     [SLOT_WIDTH-1:0] beat_slot_s1;
  logic     [BEAT_WIDTH-1:0] beat_index_s1;
  logic     [ DATA_BITS-1:0] beat_data_s1;
  lz_lane_t [     LANES-1:0] beat_lanes_4k_s1;
  lz_lane_t [     LANES-1:0] beat_lanes_1k_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_s1 <= 1'b0;
    end else begin
      beat_valid_s1 <= beat_take;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_take) begin
      beat_slot_s1     <= fill_slot_q;
      beat_index_s1    <= rx_beat_q;
      beat_data_s1     <= lzc_enc_beat.data;
      beat_lanes_4k_s1 <= lzc_enc_beat.lane_4k;
      beat_lanes_1k_s1 <= lzc_enc_beat.lane_1k;
    end
  end

  // Block sizes and sequence records of both streams
  logic [1:0] size_4k_ram_write;
  logic [1:0][BUFFER_ADDR_WIDTH-1:0] size_4k_ram_addr;
  seq_record_t [1:0] size_4k_ram_wdata;
  logic size_4k_top_valid;
  logic [SLOT_WIDTH-1:0] size_4k_top_slot;
  logic [1:0] size_4k_top_chunk;
  chunk_len_t size_4k_top_bytes;
  logic [1:0] size_1k_ram_write;
  logic [1:0][BUFFER_ADDR_WIDTH-1:0] size_1k_ram_addr;
  seq_record_t [1:0] size_1k_ram_wdata;
  logic size_1k_top_valid;
  logic [SLOT_WIDTH-1:0] size_1k_top_slot;
  logic [1:0] size_1k_top_chunk;
  chunk_len_t size_1k_top_bytes;

  rga_enc_size #(
      .CHUNK_BEATS(BEATS_PER_PAGE)
  ) size_4k (
      .clk           (clk),
      .rst_n         (rst_n),
      .rx_size_valid (beat_valid_s1),
      .rx_size_lanes (beat_lanes_4k_s1),
      .rx_size_beat  (beat_index_s1),
      .rx_size_slot  (beat_slot_s1),
      .size_ram_write(size_4k_ram_write),
      .size_ram_addr (size_4k_ram_addr),
      .size_ram_wdata(size_4k_ram_wdata),
      .size_top_valid(size_4k_top_valid),
      .size_top_slot (size_4k_top_slot),
      .size_top_chunk(size_4k_top_chunk),
      .size_top_bytes(size_4k_top_bytes)
  );

  rga_enc_size #(
      .CHUNK_BEATS(BEATS_PER_1K)
  ) size_1k (
      .clk           (clk),
      .rst_n         (rst_n),
      .rx_size_valid (beat_valid_s1),
      .rx_size_lanes (beat_lanes_1k_s1),
      .rx_size_beat  (beat_index_s1),
      .rx_size_slot  (beat_slot_s1),
      .size_ram_write(size_1k_ram_write),
      .size_ram_addr (size_1k_ram_addr),
      .size_ram_wdata(size_1k_ram_wdata),
      .size_top_valid(size_1k_top_valid),
      .size_top_slot (size_1k_top_slot),
      .size_top_chunk(size_1k_top_chunk),
      .size_top_bytes(size_1k_top_bytes)
  );

  // Deflate candidate sizes, one entry per page in page order
  logic huff_top_sizes_valid;
  logic huff_top_sizes_ready;
  deflate_sizes_t huff_top_sizes;
  logic [RING_WIDTH-1:0] huff_top_ring;
  logic dcode_huff_code_read;
  code_addr_t dcode_huff_code_addr;
  code_entries_t huff_dcode_code;
  logic pack_huff_head_read;
  head_addr_t pack_huff_head_addr;
  logic [HEAD_WORD_BITS-1:0] huff_pack_head;
  logic [RING_WIDTH-1:0] flow_huff_ring;
  logic [rga_lzc_pkg::HIST_SET_WIDTH-1:0] flow_huff_set;
  logic [HEAD_BITS_WIDTH-1:0] huff_flow_bits;
  logic huff_flow_written;

  rga_enc_huff huff (
      .clk                  (clk),
      .rst_n                (rst_n),
      .lzc_huff_done_valid  (lzc_enc_hist_done_valid),
      .lzc_huff_done        (lzc_enc_hist_done),
      .huff_lzc_hist_read   (enc_lzc_hist_read),
      .huff_lzc_hist_addr   (enc_lzc_hist_addr),
      .lzc_huff_hist_counts (lzc_enc_hist_counts),
      .huff_lzc_hist_release(enc_lzc_hist_release),
      .huff_top_sizes_valid (huff_top_sizes_valid),
      .huff_top_sizes_ready (huff_top_sizes_ready),
      .huff_top_sizes       (huff_top_sizes),
      .huff_top_ring        (huff_top_ring),
      .top_huff_code_read   (dcode_huff_code_read),
      .top_huff_code_addr   (dcode_huff_code_addr),
      .huff_top_code        (huff_dcode_code),
      .top_huff_head_read   (pack_huff_head_read),
      .top_huff_head_addr   (pack_huff_head_addr),
      .huff_top_head        (huff_pack_head),
      .top_huff_bits_ring   (flow_huff_ring),
      .top_huff_bits_set    (flow_huff_set),
      .huff_top_bits        (huff_flow_bits),
      .huff_top_written     (huff_flow_written)
  );

  // Select stage
  logic [SLOT_WIDTH-1:0] select_slot_q;
  logic top_select_valid;
  logic top_select_ready;
  logic select_top_valid;
  page_choice_t select_top_choice;
  deflate_sizes_t deflate_select_sizes;

  // A page waits for its Deflate sizes only when the Deflate branch is open.
  // Otherwise it goes ahead, and its queue entry is dropped when it arrives.
  logic [SLOT_WIDTH:0] sizes_skip_q;
  logic sizes_wanted;
  logic sizes_drop;
  logic select_take;

  assign sizes_wanted = csr_enc_deflate_enable;
  assign sizes_drop = huff_top_sizes_valid && (sizes_skip_q != '0);
  assign top_select_valid = (slot_state_q[select_slot_q] == SLOT_FULL) &&
      slot_sized_q[select_slot_q] &&
      (!sizes_wanted || (huff_top_sizes_valid && (sizes_skip_q == '0)));
  assign select_take = top_select_valid && top_select_ready;
  assign huff_top_sizes_ready = sizes_drop || (select_take && sizes_wanted);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sizes_skip_q <= '0;
    end else if (sizes_drop != (select_take && !sizes_wanted)) begin
      sizes_skip_q <= sizes_drop ? sizes_skip_q - 1'b1 : sizes_skip_q + 1'b1;
    end
  end

  always_comb begin
    deflate_select_sizes = huff_top_sizes;
    deflate_select_sizes.valid = sizes_wanted;
  end

  rga_enc_select select (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .top_select_valid       (top_select_valid),
      .top_select_ready       (top_select_ready),
      .top_select_job         (slot_job_q[select_slot_q]),
      .top_select_zero        (slot_zero_q[select_slot_q]),
      .top_select_poison      (slot_poison_q[select_slot_q]),
      .top_select_size_4k     (slot_size_4k_q[select_slot_q]),
      .top_select_size_1k     (slot_size_1k_q[select_slot_q]),
      .deflate_select_sizes   (deflate_select_sizes),
      .csr_enc_mu_blk         (csr_enc_mu_blk),
      .csr_enc_mu_huff        (csr_enc_mu_huff),
      .csr_enc_phi            (csr_enc_phi),
      .csr_enc_seg_log2       (csr_enc_seg_log2),
      .csr_enc_deflate_enable (csr_enc_deflate_enable),
      .enc_alloc_req_valid    (enc_alloc_req_valid),
      .enc_alloc_req_ready    (enc_alloc_req_ready),
      .enc_alloc_req          (enc_alloc_req),
      .alloc_enc_grant_valid  (alloc_enc_grant_valid),
      .alloc_enc_grant_ready  (alloc_enc_grant_ready),
      .alloc_enc_grant        (alloc_enc_grant),
      .enc_pbuf_withdraw_valid(enc_pbuf_withdraw_valid),
      .enc_pbuf_withdraw_ready(enc_pbuf_withdraw_ready),
      .enc_pbuf_withdraw_job  (enc_pbuf_withdraw_job),
      .select_top_valid       (select_top_valid),
      .select_top_choice      (select_top_choice)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_slot_q <= '0;
    end else if (select_top_valid) begin
      select_slot_q <= next_slot(select_slot_q);
    end
  end

  // Serialize stage
  logic [ENC_SLOTS-1:0] slot_ready;
  logic [SLOT_WIDTH-1:0] serial_slot_q;
  logic page_release;

  always_comb begin
    for (int slot = 0; slot < ENC_SLOTS; slot++) begin
      slot_ready[slot] = (slot_state_q[slot] == SLOT_READY);
    end
  end

  rga_enc_serial serial (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .slot_ready            (slot_ready),
      .slot_choice_q         (slot_choice_q),
      .slot_job_q            (slot_job_q),
      .slot_poison_q         (slot_poison_q),
      .slot_ring_q           (slot_ring_q),
      .serial_slot_q         (serial_slot_q),
      .page_release          (page_release),
      .beat_valid_s1         (beat_valid_s1),
      .beat_slot_s1          (beat_slot_s1),
      .beat_index_s1         (beat_index_s1),
      .beat_data_s1          (beat_data_s1),
      .beat_lanes_4k_s1      (beat_lanes_4k_s1),
      .beat_lanes_1k_s1      (beat_lanes_1k_s1),
      .size_4k_ram_write     (size_4k_ram_write),
      .size_4k_ram_addr      (size_4k_ram_addr),
      .size_4k_ram_wdata     (size_4k_ram_wdata),
      .size_1k_ram_write     (size_1k_ram_write),
      .size_1k_ram_addr      (size_1k_ram_addr),
      .size_1k_ram_wdata     (size_1k_ram_wdata),
      .dcode_huff_code_read  (dcode_huff_code_read),
      .dcode_huff_code_addr  (dcode_huff_code_addr),
      .huff_dcode_code       (huff_dcode_code),
      .pack_huff_head_read   (pack_huff_head_read),
      .pack_huff_head_addr   (pack_huff_head_addr),
      .huff_pack_head        (huff_pack_head),
      .flow_huff_ring        (flow_huff_ring),
      .flow_huff_set         (flow_huff_set),
      .huff_flow_bits        (huff_flow_bits),
      .huff_flow_written     (huff_flow_written),
      .enc_integ_commit_valid(enc_integ_commit_valid),
      .enc_integ_commit_ready(enc_integ_commit_ready),
      .enc_integ_commit      (enc_integ_commit),
      .enc_integ_poison      (enc_integ_poison),
      .enc_integ_chunk_valid (enc_integ_chunk_valid),
      .enc_integ_chunk_ready (enc_integ_chunk_ready),
      .enc_integ_chunk       (enc_integ_chunk)
  );

  // Slot bookkeeping
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_state_q <= {ENC_SLOTS{SLOT_FREE}};
      slot_sized_q <= '0;
    end else begin
      for (int slot = 0; slot < ENC_SLOTS; slot++) begin
        if (rx_complete && (fill_slot_q == SLOT_WIDTH'(slot))) begin
          slot_state_q[slot] <= SLOT_FULL;
        end else if (top_select_valid && top_select_ready &&
                     (select_slot_q == SLOT_WIDTH'(slot))) begin
          slot_state_q[slot] <= SLOT_SELECT;
        end else if (select_top_valid && (select_slot_q == SLOT_WIDTH'(slot))) begin
          slot_state_q[slot] <= SLOT_READY;
        end else if (page_release && (serial_slot_q == SLOT_WIDTH'(slot))) begin
          slot_state_q[slot] <= SLOT_FREE;
        end
        if (size_4k_top_valid && (size_4k_top_slot == SLOT_WIDTH'(slot))) begin
          slot_sized_q[slot] <= 1'b1;
        end else if (page_release && (serial_slot_q == SLOT_WIDTH'(slot))) begin
          slot_sized_q[slot] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < ENC_SLOTS; slot++) begin
      if (rx_complete && (fill_slot_q == SLOT_WIDTH'(slot))) begin
        slot_job_q[slot] <= job_take ? lzc_enc_job : rx_job_q;
        slot_poison_q[slot] <= job_take ? lzc_enc_poison : rx_poison_q;
        slot_zero_q[slot] <= beat_last_take ? lzc_enc_page_end.zero_page : rx_zero_q;
      end
      if (size_4k_top_valid && (size_4k_top_slot == SLOT_WIDTH'(slot))) begin
        slot_size_4k_q[slot] <= size_4k_top_bytes;
      end
      if (size_1k_top_valid && (size_1k_top_slot == SLOT_WIDTH'(slot))) begin
        slot_size_1k_q[slot][size_1k_top_chunk] <= size_1k_top_bytes;
      end
      if (select_top_valid && (select_slot_q == SLOT_WIDTH'(slot))) begin
        slot_choice_q[slot] <= select_top_choice;
      end
      if (select_take && (select_slot_q == SLOT_WIDTH'(slot))) begin
        slot_ring_q[slot] <= huff_top_ring;
      end
    end
  end

endmodule
