// Deflate codes and candidate sizes of each page. rga_enc_code reads the five
// histogram sets of a page from the compressor, rga_enc_head turns their code
// lengths and body sizes into stream sizes, and the sizes are collected per
// compressor page slot until all five are in. Pages complete in page order, so
// the queue pairs with the pages of the select stage.
module rga_enc_huff
  import rga_pkg::*;
  import rga_lzc_pkg::*;
  import rga_enc_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
    input  logic           lzc_huff_done_valid,
    input  hist_done_t     lzc_huff_done,
    output logic           huff_lzc_hist_read,
    output hist_addr_t     huff_lzc_hist_addr,
    input  hist_counts_t   lzc_huff_hist_counts,
    output logic           huff_lzc_hist_release,
    output logic           huff_top_sizes_valid,
    input  logic           huff_top_sizes_ready,
    output deflate_sizes_t huff_top_sizes
);

  localparam int unsigned PAGE_SLOTS = 2;
  localparam int unsigned QUEUE_DEPTH = 4;

  // Code lengths and body sizes
  logic code_head_lengths_valid;
  code_word_t code_head_lengths;
  logic code_head_sizes_valid;
  code_sizes_t code_head_sizes;

  rga_enc_code code (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .lzc_code_done_valid   (lzc_huff_done_valid),
      .lzc_code_done         (lzc_huff_done),
      .code_lzc_hist_read    (huff_lzc_hist_read),
      .code_lzc_hist_addr    (huff_lzc_hist_addr),
      .lzc_code_hist_counts  (lzc_huff_hist_counts),
      .code_lzc_hist_release (huff_lzc_hist_release),
      .code_top_lengths_valid(code_head_lengths_valid),
      .code_top_lengths      (code_head_lengths),
      .code_top_sizes_valid  (code_head_sizes_valid),
      .code_top_sizes        (code_head_sizes)
  );

  // Stream sizes
  logic head_top_valid;
  deflate_set_size_t head_top_size;

  rga_enc_head head (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .code_head_lengths_valid(code_head_lengths_valid),
      .code_head_lengths      (code_head_lengths),
      .code_head_sizes_valid  (code_head_sizes_valid),
      .code_head_sizes        (code_head_sizes),
      .head_top_valid         (head_top_valid),
      .head_top_size          (head_top_size)
  );

  // Sizes per compressor page slot
  logic [PAGE_SLOTS-1:0][HIST_SETS-1:0] have_q;
  chunk_len_t [PAGE_SLOTS-1:0][HIST_SETS-1:0] size_q;
  logic [HIST_SETS-1:0] have_next;
  chunk_len_t [HIST_SETS-1:0] size_next;
  logic page_complete;
  deflate_sizes_t queue_push;
  logic queue_ready;
  logic [$clog2(QUEUE_DEPTH+1)-1:0] queue_count;

  always_comb begin
    have_next = have_q[head_top_size.page_select];
    size_next = size_q[head_top_size.page_select];
    have_next[head_top_size.set] = 1'b1;
    size_next[head_top_size.set] = head_top_size.bytes;
  end

  assign page_complete = head_top_valid && (have_next == '1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      have_q <= '0;
    end else if (head_top_valid) begin
      have_q[head_top_size.page_select] <= page_complete ? '0 : have_next;
    end
  end

  always_ff @(posedge clk) begin
    if (head_top_valid) begin
      size_q[head_top_size.page_select] <= size_next;
    end
  end

  // Set 0 is the 4 KB stream and set 1 + c is chunk c
  always_comb begin
    queue_push.valid = 1'b1;
    queue_push.size_4k = size_next[0];
    for (int chunk = 0; chunk < CHUNKS_PER_PAGE; chunk++) begin
      queue_push.size_1k[chunk] = size_next[chunk+1];
    end
  end

  rga_fifo #(
      .DEPTH (QUEUE_DEPTH),
      .data_t(deflate_sizes_t)
  ) page_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (page_complete),
      .in_ready  (queue_ready),
      .in_data   (queue_push),
      .out_valid (huff_top_sizes_valid),
      .out_ready (huff_top_sizes_ready),
      .out_data  (huff_top_sizes),
      .fifo_count(queue_count)
  );

endmodule
