// Deflate codes and candidate sizes of each page. rga_enc_code reads the five
// histogram sets of a page from the compressor, rga_enc_head turns their code
// lengths and body sizes into stream sizes, and rga_enc_hwrite stores each
// set's canonical codes and dynamic header for the serializer. Sizes are
// collected per compressor page slot until all five are in. Pages complete in
// page order, so the queue pairs with the pages of the select stage.
module rga_enc_huff
  import rga_pkg::*;
  import rga_lzc_pkg::*;
  import rga_enc_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 lzc_huff_done_valid,
    input  hist_done_t                           lzc_huff_done,
    output logic                                 huff_lzc_hist_read,
    output hist_addr_t                           huff_lzc_hist_addr,
    input  hist_counts_t                         lzc_huff_hist_counts,
    output logic                                 huff_lzc_hist_release,
    output logic                                 huff_top_sizes_valid,
    input  logic                                 huff_top_sizes_ready,
    output deflate_sizes_t                       huff_top_sizes,
    output logic           [     RING_WIDTH-1:0] huff_top_ring,
    // Stored codes, headers and header lengths of the last four pages
    input  logic                                 top_huff_code_read,
    input  code_addr_t                           top_huff_code_addr,
    output code_entries_t                        huff_top_code,
    input  logic                                 top_huff_head_read,
    input  head_addr_t                           top_huff_head_addr,
    output logic           [ HEAD_WORD_BITS-1:0] huff_top_head,
    input  logic           [     RING_WIDTH-1:0] top_huff_bits_ring,
    input  logic           [ HIST_SET_WIDTH-1:0] top_huff_bits_set,
    output logic           [HEAD_BITS_WIDTH-1:0] huff_top_bits,
    output logic                                 huff_top_written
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
  logic head_write_cl_valid;
  cl_code_t head_write_cl;

  rga_enc_head head (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .code_head_lengths_valid(code_head_lengths_valid),
      .code_head_lengths      (code_head_lengths),
      .code_head_sizes_valid  (code_head_sizes_valid),
      .code_head_sizes        (code_head_sizes),
      .head_top_valid         (head_top_valid),
      .head_top_size          (head_top_size),
      .head_write_cl_valid    (head_write_cl_valid),
      .head_write_cl          (head_write_cl)
  );

  // Codes and headers
  logic write_store_code_valid;
  code_addr_t write_store_code_addr;
  code_entries_t write_store_code;
  logic write_store_head_valid;
  head_addr_t write_store_head_addr;
  logic [HEAD_WORD_BITS-1:0] write_store_head;
  logic write_store_open_valid;
  logic [RING_WIDTH-1:0] write_store_open_ring;
  logic [HIST_SET_WIDTH-1:0] write_store_open_set;
  logic write_store_bits_valid;
  logic [RING_WIDTH-1:0] write_store_bits_ring;
  logic [HIST_SET_WIDTH-1:0] write_store_bits_set;
  logic [HEAD_BITS_WIDTH-1:0] write_store_bits;

  rga_enc_hwrite hwrite (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .code_write_lengths_valid(code_head_lengths_valid),
      .code_write_lengths      (code_head_lengths),
      .head_write_cl_valid     (head_write_cl_valid),
      .head_write_cl           (head_write_cl),
      .write_store_code_valid  (write_store_code_valid),
      .write_store_code_addr   (write_store_code_addr),
      .write_store_code        (write_store_code),
      .write_store_head_valid  (write_store_head_valid),
      .write_store_head_addr   (write_store_head_addr),
      .write_store_head        (write_store_head),
      .write_store_open_valid  (write_store_open_valid),
      .write_store_open_ring   (write_store_open_ring),
      .write_store_open_set    (write_store_open_set),
      .write_store_bits_valid  (write_store_bits_valid),
      .write_store_bits_ring   (write_store_bits_ring),
      .write_store_bits_set    (write_store_bits_set),
      .write_store_bits        (write_store_bits)
  );

  rga_ram_1r1w #(
      .DEPTH(2 ** $bits(code_addr_t)),
      .WIDTH($bits(code_entries_t))
  ) code_store (
      .clk           (clk),
      .ram_read      (top_huff_code_read),
      .ram_read_addr (top_huff_code_addr),
      .ram_rdata     (huff_top_code),
      .ram_write     (write_store_code_valid),
      .ram_write_addr(write_store_code_addr),
      .ram_wdata     (write_store_code)
  );

  rga_ram_1r1w #(
      .DEPTH(2 ** $bits(head_addr_t)),
      .WIDTH(HEAD_WORD_BITS)
  ) head_store (
      .clk           (clk),
      .ram_read      (top_huff_head_read),
      .ram_read_addr (top_huff_head_addr),
      .ram_rdata     (huff_top_head),
      .ram_write     (write_store_head_valid),
      .ram_write_addr(write_store_head_addr),
      .ram_wdata     (write_store_head)
  );

  // Header length of every stored set, and whether its writing has finished
  logic [STORE_PAGES-1:0][HIST_SETS-1:0][HEAD_BITS_WIDTH-1:0] bits_q;
  logic [STORE_PAGES-1:0][HIST_SETS-1:0] written_q;

  always_ff @(posedge clk) begin
    if (write_store_bits_valid) begin
      bits_q[write_store_bits_ring][write_store_bits_set] <= write_store_bits;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
    end else begin
      if (write_store_open_valid) begin
        written_q[write_store_open_ring][write_store_open_set] <= 1'b0;
      end
      if (write_store_bits_valid) begin
        written_q[write_store_bits_ring][write_store_bits_set] <= 1'b1;
      end
    end
  end

  assign huff_top_bits = bits_q[top_huff_bits_ring][top_huff_bits_set];
  assign huff_top_written = written_q[top_huff_bits_ring][top_huff_bits_set];

  // Sizes per compressor page slot, and the store slot of the page: pages of
  // one compressor slot alternate between two store slots
  typedef struct packed {
    deflate_sizes_t sizes;
    logic [RING_WIDTH-1:0] ring;
  } page_entry_t;

  logic [PAGE_SLOTS-1:0] generation_q;
  page_entry_t queue_entry;
  page_entry_t queue_out;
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
      generation_q <= '0;
    end else if (head_top_valid) begin
      have_q[head_top_size.page_select] <= page_complete ? '0 : have_next;
      if (page_complete) begin
        generation_q[head_top_size.page_select] <= !generation_q[head_top_size.page_select];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (head_top_valid) begin
      size_q[head_top_size.page_select] <= size_next;
    end
  end

  // Set 0 is the 4 KB stream and set 1 + c is chunk c
  always_comb begin
    queue_push.valid   = 1'b1;
    queue_push.size_4k = size_next[0];
    for (int chunk = 0; chunk < CHUNKS_PER_PAGE; chunk++) begin
      queue_push.size_1k[chunk] = size_next[chunk+1];
    end
  end

  assign queue_entry = '{
          sizes: queue_push,
          ring: {generation_q[head_top_size.page_select], head_top_size.page_select}
      };

  rga_fifo #(
      .DEPTH (QUEUE_DEPTH),
      .data_t(page_entry_t)
  ) page_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (page_complete),
      .in_ready  (queue_ready),
      .in_data   (queue_entry),
      .out_valid (huff_top_sizes_valid),
      .out_ready (huff_top_sizes_ready),
      .out_data  (queue_out),
      .fifo_count(queue_count)
  );

  assign huff_top_sizes = queue_out.sizes;
  assign huff_top_ring  = queue_out.ring;

endmodule
