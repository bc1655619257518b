// One compressor of the compression path: rga_lzc, rga_enc and write-side
// rga_integ in a row, with the stream adapter in front and the commit hold
// behind. The encoder takes a page's job and line-poison mask together with
// the page's last beat, because the mask is only complete once line 63 has
// entered the compressor. Pages are counted from their job to their commit
// or withdraw, which tells the cluster when this compressor is idle.
module rga_top_compress_lane
  import rga_pkg::*;
  import rga_top_compress_pkg::*;
#(
    parameter int unsigned SUBS = 8
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  rga_csr_pkg::csr_cfg_t                      csr_cfg,
    // Eviction stream
    input  logic                                       front_lane_line_valid,
    output logic                                       lane_front_line_ready,
    input  rga_pbuf_pkg::pbuf_stream_line_t            front_lane_line,
    // Slab request and grant
    output logic                                       lane_slab_request_valid,
    input  logic                                       slab_lane_request_ready,
    output slab_req_t                                  lane_slab_request,
    input  logic                                       slab_lane_grant_valid,
    output logic                                       lane_slab_grant_ready,
    input  slab_grant_t                                slab_lane_grant,
    // Withdrawn eviction
    output logic                                       lane_top_withdraw_valid,
    input  logic                                       top_lane_withdraw_ready,
    output evict_job_t                                 lane_top_withdraw,
    // Stripe writes
    output logic                                       lane_top_write_valid,
    input  logic                                       top_lane_write_ready,
    output stripe_write_t                              lane_top_write,
    output sub_t                                       lane_top_write_sub,
    // Write completions and commits
    input  logic                            [SUBS-1:0] mem_lane_done_valid,
    input  rga_chan_pkg::chan_write_done_t  [SUBS-1:0] mem_lane_done,
    output logic                                       lane_top_commit_valid,
    input  logic                                       top_lane_commit_ready,
    output evict_commit_t                              lane_top_commit,
    output logic                                       lane_top_busy
);

  // Stream into the compressor
  logic stream_lzc_job_valid;
  logic lzc_stream_job_ready;
  evict_job_t stream_lzc_job;
  logic stream_lzc_line_valid;
  logic lzc_stream_line_ready;
  evict_line_t stream_lzc_line;
  logic stream_enc_poison_valid;
  logic enc_stream_poison_ready;
  page_poison_t stream_enc_poison;

  rga_top_compress_stream stream (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .front_stream_line_valid(front_lane_line_valid),
      .stream_front_line_ready(lane_front_line_ready),
      .front_stream_line      (front_lane_line),
      .stream_lzc_job_valid   (stream_lzc_job_valid),
      .lzc_stream_job_ready   (lzc_stream_job_ready),
      .stream_lzc_job         (stream_lzc_job),
      .stream_lzc_line_valid  (stream_lzc_line_valid),
      .lzc_stream_line_ready  (lzc_stream_line_ready),
      .stream_lzc_line        (stream_lzc_line),
      .stream_enc_poison_valid(stream_enc_poison_valid),
      .enc_stream_poison_ready(enc_stream_poison_ready),
      .stream_enc_poison      (stream_enc_poison)
  );

  // Compressor
  logic lzc_enc_beat_valid;
  logic lzc_enc_beat_ready;
  lz_beat_t lzc_enc_beat;
  rga_lzc_pkg::lzc_side_t lzc_enc_side;

  // Deflate histograms, read by the encoder
  logic lzc_enc_hist_done_valid;
  rga_lzc_pkg::hist_done_t lzc_enc_hist_done;
  logic enc_lzc_hist_read;
  rga_lzc_pkg::hist_addr_t enc_lzc_hist_addr;
  rga_lzc_pkg::hist_counts_t lzc_enc_hist_counts;
  logic enc_lzc_hist_release;

  rga_lzc lzc (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .pbuf_lzc_job_valid     (stream_lzc_job_valid),
      .pbuf_lzc_job_ready     (lzc_stream_job_ready),
      .pbuf_lzc_job           (stream_lzc_job),
      .pbuf_lzc_line_valid    (stream_lzc_line_valid),
      .pbuf_lzc_line_ready    (lzc_stream_line_ready),
      .pbuf_lzc_line          (stream_lzc_line),
      .lzc_enc_beat_valid     (lzc_enc_beat_valid),
      .lzc_enc_beat_ready     (lzc_enc_beat_ready),
      .lzc_enc_beat           (lzc_enc_beat),
      .lzc_enc_side           (lzc_enc_side),
      .enc_lzc_hist_read      (enc_lzc_hist_read),
      .enc_lzc_hist_addr      (enc_lzc_hist_addr),
      .lzc_enc_hist_counts    (lzc_enc_hist_counts),
      .lzc_enc_hist_done_valid(lzc_enc_hist_done_valid),
      .lzc_enc_hist_done      (lzc_enc_hist_done),
      .enc_lzc_hist_release   (enc_lzc_hist_release)
  );

  // Job and mask ride with the last beat
  logic page_last_beat;
  logic beat_open;
  logic adapt_enc_job_valid;
  logic enc_adapt_job_ready;
  logic adapt_enc_beat_valid;
  logic enc_adapt_beat_ready;
  rga_enc_pkg::lz_page_end_t adapt_enc_page_end;

  assign page_last_beat = lzc_enc_beat.last;
  assign beat_open = !page_last_beat || stream_enc_poison_valid;
  assign adapt_enc_beat_valid = lzc_enc_beat_valid && beat_open;
  assign lzc_enc_beat_ready = enc_adapt_beat_ready && beat_open;
  assign adapt_enc_job_valid = lzc_enc_beat_valid && page_last_beat && stream_enc_poison_valid;
  assign enc_stream_poison_ready = adapt_enc_job_valid && enc_adapt_job_ready;
  assign adapt_enc_page_end.zero_page = lzc_enc_side.zero;

  // Encoder
  logic enc_integ_commit_valid;
  logic enc_integ_commit_ready;
  evict_commit_t enc_integ_commit;
  rga_enc_pkg::line_poison_t enc_integ_poison;
  logic enc_integ_chunk_valid;
  logic enc_integ_chunk_ready;
  chunk_beat_t enc_integ_chunk;

  rga_enc enc (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .lzc_enc_job_valid      (adapt_enc_job_valid),
      .lzc_enc_job_ready      (enc_adapt_job_ready),
      .lzc_enc_job            (lzc_enc_side.job),
      .lzc_enc_poison         (stream_enc_poison.mask),
      .lzc_enc_beat_valid     (adapt_enc_beat_valid),
      .lzc_enc_beat_ready     (enc_adapt_beat_ready),
      .lzc_enc_beat           (lzc_enc_beat),
      .lzc_enc_page_end       (adapt_enc_page_end),
      .lzc_enc_hist_done_valid(lzc_enc_hist_done_valid),
      .lzc_enc_hist_done      (lzc_enc_hist_done),
      .enc_lzc_hist_read      (enc_lzc_hist_read),
      .enc_lzc_hist_addr      (enc_lzc_hist_addr),
      .lzc_enc_hist_counts    (lzc_enc_hist_counts),
      .enc_lzc_hist_release   (enc_lzc_hist_release),
      .csr_enc_mu_blk         (csr_cfg.mu_blk),
      .csr_enc_mu_huff        (csr_cfg.mu_huff),
      .csr_enc_phi            (rga_enc_pkg::CSR_WIDTH'(csr_cfg.phi)),
      .csr_enc_seg_log2       (csr_cfg.seg_log2),
      .csr_enc_deflate_enable (csr_cfg.deflate_enable),
      .enc_alloc_req_valid    (lane_slab_request_valid),
      .enc_alloc_req_ready    (slab_lane_request_ready),
      .enc_alloc_req          (lane_slab_request),
      .alloc_enc_grant_valid  (slab_lane_grant_valid),
      .alloc_enc_grant_ready  (lane_slab_grant_ready),
      .alloc_enc_grant        (slab_lane_grant),
      .enc_pbuf_withdraw_valid(lane_top_withdraw_valid),
      .enc_pbuf_withdraw_ready(top_lane_withdraw_ready),
      .enc_pbuf_withdraw_job  (lane_top_withdraw),
      .enc_integ_commit_valid (enc_integ_commit_valid),
      .enc_integ_commit_ready (enc_integ_commit_ready),
      .enc_integ_commit       (enc_integ_commit),
      .enc_integ_poison       (enc_integ_poison),
      .enc_integ_chunk_valid  (enc_integ_chunk_valid),
      .enc_integ_chunk_ready  (enc_integ_chunk_ready),
      .enc_integ_chunk        (enc_integ_chunk)
  );

  // Header and chunk queues. Integrity takes a header only once the page
  // before it has gone out, so its beats follow their own header out of the
  // separate queues in order, and the encoder can move on to the next page.
  rga_enc_pkg::commit_entry_t enc_head_entry;
  rga_enc_pkg::commit_entry_t head_integ_entry;
  logic head_integ_valid;
  logic integ_head_ready;

  assign enc_head_entry.commit = enc_integ_commit;
  assign enc_head_entry.poison = enc_integ_poison;

  rga_fifo #(
      .DEPTH (HEAD_DEPTH),
      .data_t(rga_enc_pkg::commit_entry_t)
  ) head_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (enc_integ_commit_valid),
      .in_ready  (enc_integ_commit_ready),
      .in_data   (enc_head_entry),
      .out_valid (head_integ_valid),
      .out_ready (integ_head_ready),
      .out_data  (head_integ_entry),
      .fifo_count()
  );

  logic chunk_integ_valid;
  logic integ_chunk_ready;
  chunk_beat_t chunk_integ_beat;

  rga_fifo #(
      .DEPTH (CHUNK_DEPTH),
      .data_t(chunk_beat_t)
  ) chunk_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (enc_integ_chunk_valid),
      .in_ready  (enc_integ_chunk_ready),
      .in_data   (enc_integ_chunk),
      .out_valid (chunk_integ_valid),
      .out_ready (integ_chunk_ready),
      .out_data  (chunk_integ_beat),
      .fifo_count()
  );

  // Headers enter integrity only while the hold has room
  logic hold_enc_room;
  logic hold_integ_commit_valid;
  logic integ_hold_commit_ready;
  logic enc_hold_push;
  rga_integ_pkg::wr_poison_t hold_integ_poison;

  assign hold_integ_commit_valid = head_integ_valid && hold_enc_room;
  assign integ_head_ready = integ_hold_commit_ready && hold_enc_room;
  assign enc_hold_push = head_integ_valid && integ_head_ready;
  assign hold_integ_poison.mask_valid = head_integ_entry.poison.mask_valid;
  assign hold_integ_poison.mask = head_integ_entry.poison.mask;

  rga_integ_wr integ (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .enc_integ_commit_valid(hold_integ_commit_valid),
      .enc_integ_commit_ready(integ_hold_commit_ready),
      .enc_integ_commit      (head_integ_entry.commit),
      .enc_integ_poison      (hold_integ_poison),
      .enc_integ_chunk_valid (chunk_integ_valid),
      .enc_integ_chunk_ready (integ_chunk_ready),
      .enc_integ_chunk       (chunk_integ_beat),
      .integ_chan_write_valid(lane_top_write_valid),
      .integ_chan_write_ready(top_lane_write_ready),
      .integ_chan_write      (lane_top_write),
      .integ_chan_write_sub  (lane_top_write_sub)
  );

  // Commit hold
  rga_top_compress_hold #(
      .SUBS(SUBS)
  ) hold (
      .clk                (clk),
      .rst_n              (rst_n),
      .hold_enc_room      (hold_enc_room),
      .enc_hold_push      (enc_hold_push),
      .enc_hold_commit    (head_integ_entry.commit),
      .mem_hold_done_valid(mem_lane_done_valid),
      .mem_hold_done      (mem_lane_done),
      .hold_merge_valid   (lane_top_commit_valid),
      .merge_hold_ready   (top_lane_commit_ready),
      .hold_merge_commit  (lane_top_commit)
  );

  // Pages in flight
  logic [LANE_PAGES_WIDTH-1:0] pages_q;
  logic page_enter;
  logic page_commit;
  logic page_withdraw;

  assign page_enter = stream_lzc_job_valid && lzc_stream_job_ready;
  assign page_commit = lane_top_commit_valid && top_lane_commit_ready;
  assign page_withdraw = lane_top_withdraw_valid && top_lane_withdraw_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pages_q <= '0;
    end else if (page_enter || page_commit || page_withdraw) begin
      pages_q <= pages_q + LANE_PAGES_WIDTH'(page_enter) - LANE_PAGES_WIDTH'(page_commit) -
          LANE_PAGES_WIDTH'(page_withdraw);
    end
  end

  assign lane_top_busy = (pages_q != '0);

endmodule
