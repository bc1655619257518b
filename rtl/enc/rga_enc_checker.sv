// Encoder handshakes, stream rules from the compressor and internal invariants
module rga_enc_checker
  import rga_pkg::*;
  import rga_enc_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           lzc_enc_job_valid,
    input logic                           lzc_enc_job_ready,
    input evict_job_t                     lzc_enc_job,
    input logic                           lzc_enc_beat_valid,
    input logic                           lzc_enc_beat_ready,
    input lz_beat_t                       lzc_enc_beat,
    input lz_page_end_t                   lzc_enc_page_end,
    input logic          [BEAT_WIDTH-1:0] rx_beat_q,
    input logic                           enc_alloc_req_valid,
    input logic                           enc_alloc_req_ready,
    input slab_req_t                      enc_alloc_req,
    input logic                           alloc_enc_grant_valid,
    input logic                           alloc_enc_grant_ready,
    input slab_grant_t                    alloc_enc_grant,
    input logic                           enc_pbuf_withdraw_valid,
    input logic                           enc_pbuf_withdraw_ready,
    input evict_job_t                     enc_pbuf_withdraw_job,
    input logic                           enc_integ_commit_valid,
    input logic                           enc_integ_commit_ready,
    input evict_commit_t                  enc_integ_commit,
    input line_poison_t                   enc_integ_poison,
    input logic                           enc_integ_chunk_valid,
    input logic                           enc_integ_chunk_ready,
    input chunk_beat_t                    enc_integ_chunk,
    input logic                           top_select_valid,
    input logic                           top_select_ready,
    input logic                           size_4k_top_valid,
    input logic          [           1:0] size_4k_top_chunk,
    input logic                           size_1k_top_valid,
    input logic          [           1:0] size_1k_top_chunk
);

  localparam int unsigned POSITION_WIDTH = PAGE_OFFSET_WIDTH + 1;

  // Handshakes hold until accepted
  job_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      lzc_enc_job_valid && !lzc_enc_job_ready |=> lzc_enc_job_valid && $stable(
      lzc_enc_job
  ));

  beat_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      lzc_enc_beat_valid && !lzc_enc_beat_ready |=> lzc_enc_beat_valid && $stable(
      lzc_enc_beat
  ));

  alloc_req_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      enc_alloc_req_valid && !enc_alloc_req_ready |=>
      enc_alloc_req_valid && $stable(
      enc_alloc_req
  ));

  grant_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_enc_grant_valid && !alloc_enc_grant_ready |=>
      alloc_enc_grant_valid && $stable(
      alloc_enc_grant
  ));

  withdraw_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      enc_pbuf_withdraw_valid && !enc_pbuf_withdraw_ready |=>
      enc_pbuf_withdraw_valid && $stable(
      enc_pbuf_withdraw_job
  ));

  head_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      enc_integ_commit_valid && !enc_integ_commit_ready |=>
      enc_integ_commit_valid && $stable(
      enc_integ_commit
  ));

  out_beat_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      enc_integ_chunk_valid && !enc_integ_chunk_ready |=>
      enc_integ_chunk_valid && $stable(
      enc_integ_chunk
  ));

  select_handshake_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      top_select_valid && !top_select_ready |=> top_select_valid);

  // Beat numbering from the compressor
  beat_index_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      lzc_enc_beat_valid && lzc_enc_beat_ready |->
      (lzc_enc_beat.beat == rx_beat_q) &&
      (lzc_enc_beat.last == (rx_beat_q == BEAT_WIDTH'(BEATS_PER_PAGE - 1))));

  // Zero-page flag against the page bytes
  logic data_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_seen_q <= 1'b0;
    end else if (lzc_enc_beat_valid && lzc_enc_beat_ready) begin
      data_seen_q <= lzc_enc_beat.last ? 1'b0 : (data_seen_q || (lzc_enc_beat.data != '0));
    end
  end

  zero_flag_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      lzc_enc_beat_valid && lzc_enc_beat_ready && lzc_enc_beat.last |->
      lzc_enc_page_end.zero_page == (!data_seen_q && (lzc_enc_beat.data == '0)));

  // LZ4 block rules on both streams
  logic [LANES-1:0] rule_4k_ok;
  logic [LANES-1:0] rule_1k_ok;
  logic [2:0] matches_4k;
  logic [2:0] matches_1k;

  always_comb begin
    matches_4k = '0;
    matches_1k = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      logic [POSITION_WIDTH-1:0] page_position;
      logic [POSITION_WIDTH-1:0] chunk_position;
      lz_lane_t lane_4k;
      lz_lane_t lane_1k;
      page_position = POSITION_WIDTH'({lzc_enc_beat.beat, 3'b000}) + POSITION_WIDTH'(lane);
      chunk_position = POSITION_WIDTH'(page_position[9:0]);
      lane_4k = lzc_enc_beat.lane_4k[lane];
      lane_1k = lzc_enc_beat.lane_1k[lane];
      rule_4k_ok[lane] = (lane_4k.kind != LANE_MATCH) ||
          ((lane_4k.match_len >= MATCH_LEN_WIDTH'(MATCH_MIN)) &&
           (lane_4k.match_len <= MATCH_LEN_WIDTH'(MATCH_MAX)) &&
           (lane_4k.match_dist != '0) &&
           (POSITION_WIDTH'(lane_4k.match_dist) <= page_position) &&
           (page_position + POSITION_WIDTH'(LZ4_MFLIMIT) <= POSITION_WIDTH'(PAGE_BYTES)) &&
           (page_position + POSITION_WIDTH'(lane_4k.match_len) +
            POSITION_WIDTH'(LZ4_LAST_LITERALS) <= POSITION_WIDTH'(PAGE_BYTES)));
      rule_1k_ok[lane] = (lane_1k.kind != LANE_MATCH) ||
          ((lane_1k.match_len >= MATCH_LEN_WIDTH'(MATCH_MIN)) &&
           (lane_1k.match_len <= MATCH_LEN_WIDTH'(MATCH_MAX)) &&
           (lane_1k.match_dist != '0) &&
           (POSITION_WIDTH'(lane_1k.match_dist) <= chunk_position) &&
           (chunk_position + POSITION_WIDTH'(LZ4_MFLIMIT) <= POSITION_WIDTH'(CHUNK_1K_BYTES)) &&
           (chunk_position + POSITION_WIDTH'(lane_1k.match_len) +
            POSITION_WIDTH'(LZ4_LAST_LITERALS) <= POSITION_WIDTH'(CHUNK_1K_BYTES)));
      matches_4k = matches_4k + 3'(lane_4k.kind == LANE_MATCH);
      matches_1k = matches_1k + 3'(lane_1k.kind == LANE_MATCH);
    end
  end

  stream_4k_rules_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      lzc_enc_beat_valid |-> (rule_4k_ok == '1) && (matches_4k <= 3'd2) &&
      (lzc_enc_beat.lane_4k[LANES-1].kind != 2'd3));

  stream_1k_rules_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      lzc_enc_beat_valid |-> (rule_1k_ok == '1) && (matches_1k <= 3'd2) &&
      (lzc_enc_beat.lane_1k[LANES-1].kind != 2'd3));

  // Sizes of both streams close together at page end
  sizes_together_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      size_4k_top_valid == (size_1k_top_valid && (size_1k_top_chunk == 2'd3)));

  size_4k_chunk_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      size_4k_top_valid |-> (size_4k_top_chunk == 2'd3));

  // A grant never comes before its request is accepted
  grant_after_request_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_enc_grant_valid && alloc_enc_grant_ready && enc_alloc_req_valid |->
      enc_alloc_req_ready);

  // The allocator grants the class that was asked for
  grant_class_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_enc_grant_valid && alloc_enc_grant_ready && alloc_enc_grant.granted |->
      (alloc_enc_grant.slab_class == enc_alloc_req.slab_class));

  request_class_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      enc_alloc_req_valid |->
      (enc_alloc_req.slab_class >= SLAB_CLASS_WIDTH'(1)) &&
      (enc_alloc_req.slab_class <= SLAB_CLASS_WIDTH'(RAW_CLASS)));

  // Output beats
  out_beat_shape_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      enc_integ_chunk_valid |->
      (enc_integ_chunk.count != '0) && (enc_integ_chunk.count <= OUT_COUNT_WIDTH'(OUT_BEAT_BYTES)) &&
      ((enc_integ_chunk.count == OUT_COUNT_WIDTH'(OUT_BEAT_BYTES)) || enc_integ_chunk.chunk_last) &&
      (!enc_integ_chunk.page_last || enc_integ_chunk.chunk_last));

  head_entry_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      enc_integ_commit_valid |->
      (enc_integ_commit.entry.poison == enc_integ_poison.mask_valid) &&
      (!enc_integ_poison.mask_valid ||
       ((enc_integ_commit.entry.mode == MODE_RAW) && (enc_integ_commit.entry.seg_log2 == '0) &&
        (enc_integ_poison.mask != '0))) &&
      (enc_integ_commit.entry.reserved == '0) &&
      ((enc_integ_commit.entry.mode == MODE_ZERO) ||
       (enc_integ_commit.entry.slab_class != '0)));

endmodule
