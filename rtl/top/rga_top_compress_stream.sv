// Page-buffer eviction stream into the compressor. The first line of a page
// sends the page job ahead of its lines, because rga_lzc refuses lines until
// it holds the job. The per-line poison bits are gathered into the page's
// line-poison mask, which waits in a small queue until the encoder takes the
// page's job with its last beat.
module rga_top_compress_stream
  import rga_pkg::*;
  import rga_top_compress_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            front_stream_line_valid,
    output logic                            stream_front_line_ready,
    input  rga_pbuf_pkg::pbuf_stream_line_t front_stream_line,
    output logic                            stream_lzc_job_valid,
    input  logic                            lzc_stream_job_ready,
    output evict_job_t                      stream_lzc_job,
    output logic                            stream_lzc_line_valid,
    input  logic                            lzc_stream_line_ready,
    output evict_line_t                     stream_lzc_line,
    output logic                            stream_enc_poison_valid,
    input  logic                            enc_stream_poison_ready,
    output page_poison_t                    stream_enc_poison
);

  logic live_q;
  logic job_sent_q;
  poison_mask_t mask_q;
  poison_mask_t mask_next;
  logic poison_room;
  logic line_open;
  logic job_take;
  logic line_take;
  logic page_done;
  page_poison_t poison_push;

  // Nothing is taken in reset or in the cycle it ends
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // Job ahead of the first line
  assign stream_lzc_job_valid = live_q && front_stream_line_valid && !job_sent_q;
  assign stream_lzc_job.page = front_stream_line.page;
  assign stream_lzc_job.frame = front_stream_line.frame;
  assign job_take = stream_lzc_job_valid && lzc_stream_job_ready;

  // The last line waits for room in the mask queue
  assign line_open = live_q && job_sent_q && (poison_room || !front_stream_line.last);
  assign stream_lzc_line_valid = front_stream_line_valid && line_open;
  assign stream_front_line_ready = lzc_stream_line_ready && line_open;
  assign stream_lzc_line.data = front_stream_line.data;
  assign stream_lzc_line.line = front_stream_line.line;
  assign stream_lzc_line.last = front_stream_line.last;
  assign line_take = stream_lzc_line_valid && lzc_stream_line_ready;
  assign page_done = line_take && front_stream_line.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_sent_q <= 1'b0;
    end else if (job_take) begin
      job_sent_q <= 1'b1;
    end else if (page_done) begin
      job_sent_q <= 1'b0;
    end
  end

  // Line-poison mask
  always_comb begin
    mask_next = mask_q;
    mask_next[front_stream_line.line] = front_stream_line.poison;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= '0;
    end else if (page_done) begin
      mask_q <= '0;
    end else if (line_take) begin
      mask_q <= mask_next;
    end
  end

  assign poison_push.page = front_stream_line.page;
  assign poison_push.mask = mask_next;

  rga_fifo #(
      .DEPTH (POISON_DEPTH),
      .data_t(page_poison_t)
  ) poison_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (page_done),
      .in_ready  (poison_room),
      .in_data   (poison_push),
      .out_valid (stream_enc_poison_valid),
      .out_ready (enc_stream_poison_ready),
      .out_data  (stream_enc_poison),
      .fifo_count()
  );

endmodule
