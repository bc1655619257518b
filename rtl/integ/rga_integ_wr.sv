// Write-side integrity for one encoder. Each chunk is cut into its CRC
// segments, every segment is followed by its CRC-32C, and the expanded block
// is packed into 64-byte codewords, RS-encoded and written as data and ECC
// stripes. The splitter waits for each segment's CRC before it moves on,
// which keeps the stream in order without a page buffer.
module rga_integ_wr
  import rga_pkg::*;
  import rga_integ_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  logic          enc_integ_commit_valid,
    output logic          enc_integ_commit_ready,
    input  evict_commit_t enc_integ_commit,
    input  wr_poison_t    enc_integ_poison,
    input  logic          enc_integ_chunk_valid,
    output logic          enc_integ_chunk_ready,
    input  chunk_beat_t   enc_integ_chunk,
    output logic          integ_chan_write_valid,
    input  logic          integ_chan_write_ready,
    output stripe_write_t integ_chan_write,
    output sub_t          integ_chan_write_sub
);

  typedef enum logic [2:0] {
    WR_IDLE,
    WR_LOAD,
    WR_CHUNK,
    WR_SEGMENT,
    WR_CRC_WAIT,
    WR_CRC_EMIT,
    WR_MASK,
    WR_FLUSH
  } wr_phase_e;

  localparam int unsigned PACK_BITS = CODEWORD_BITS + CHUNK_BEAT_BITS;
  localparam int unsigned PACK_FILL_WIDTH = 7;
  localparam int unsigned OFFSET_WIDTH = 5;

  wr_phase_e phase_q;
  logic active_q;

  // Page header
  logic [SEG_LOG2_WIDTH-1:0] seg_log2_q;
  chunk_len_t [CHUNKS_PER_PAGE-1:0] chunk_len_q;
  logic [1:0] last_chunk_q;
  wr_poison_t poison_q;
  sub_t sub_q;
  stripe_addr_t start_stripe_q;
  logic [EXPANDED_LEN_WIDTH-1:0] expanded_len_q;
  logic [CODEWORD_INDEX_WIDTH-1:0] codewords_q;
  slab_class_t data_stripes_q;

  // Segment walk
  logic [1:0] chunk_index_q;
  logic [1:0] seg_index_q;
  chunk_len_t seg_size_q;
  chunk_len_t chunk_left_q;
  chunk_len_t seg_left_q;
  logic seg_open_q;
  logic in_mask_q;
  logic [OFFSET_WIDTH-1:0] beat_offset_q;
  logic [31:0] crc_value_q;

  // Packer
  logic [PACK_BITS-1:0] pack_acc_q;
  logic [PACK_FILL_WIDTH-1:0] pack_fill_q;
  logic [CODEWORD_INDEX_WIDTH-1:0] codeword_index_q;

  // Header decode
  logic commit_accept;
  logic [1:0] chunk_count_last;
  logic [EXPANDED_LEN_WIDTH-1:0] chunk_sum;
  logic [EXPANDED_LEN_WIDTH-1:0] crc_bytes;
  logic [EXPANDED_LEN_WIDTH-1:0] expanded_len;
  logic [CODEWORD_INDEX_WIDTH-1:0] codewords;

  // Splitter
  chunk_len_t chunk_len_cur;
  chunk_len_t seg_size_cur;
  logic [OFFSET_WIDTH-1:0] beat_avail;
  logic [OFFSET_WIDTH-1:0] piece_count_data;
  logic [CHUNK_BEAT_BITS-1:0] piece_keep;
  logic piece_valid;
  logic [CHUNK_BEAT_BITS-1:0] piece_data;
  logic [CHUNK_COUNT_WIDTH-1:0] piece_count;
  logic piece_fire;
  logic piece_seg_end;
  logic crc_only;
  logic beat_pop;
  logic seg_advance;
  logic chunk_advance;
  chunk_len_t seg_left_next;

  // Packer outputs
  logic pack_ready;
  logic [PACK_BITS-1:0] pack_combined;
  logic [PACK_FILL_WIDTH-1:0] pack_total;
  logic flush_request;
  logic codeword_valid;
  logic codeword_ready;
  logic codeword_fire;
  codeword_side_t codeword_side;

  // CRC engine
  logic crc_in_valid;
  logic crc_out_valid;
  logic [31:0] crc_out;

  // Encoder to stripe assembly
  logic rsenc_valid;
  logic rsenc_ready;
  logic [CODEWORD_BITS-1:0] rsenc_message;
  logic [CHECK_BITS-1:0] rsenc_check;
  codeword_side_t rsenc_side;
  wr_stripe_t stripe_out;

  function automatic chunk_len_t min_len(input chunk_len_t left, input chunk_len_t right);
    return (left < right) ? left : right;
  endfunction

  // Header decode
  // No header is taken in reset or in the cycle it ends
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  assign enc_integ_commit_ready = (phase_q == WR_IDLE) && active_q;
  assign commit_accept = enc_integ_commit_valid && enc_integ_commit_ready;

  always_comb begin
    unique case (enc_integ_commit.entry.mode)
      MODE_LZ4_4K, MODE_DEFL_4K: chunk_count_last = 2'd0;
      default: chunk_count_last = 2'd3;
    endcase
    chunk_sum = EXPANDED_LEN_WIDTH'(enc_integ_commit.entry.chunk_len[0]);
    if (chunk_count_last != 2'd0) begin
      chunk_sum = chunk_sum + EXPANDED_LEN_WIDTH'(enc_integ_commit.entry.chunk_len[1]) +
          EXPANDED_LEN_WIDTH'(enc_integ_commit.entry.chunk_len[2]) +
          EXPANDED_LEN_WIDTH'(enc_integ_commit.entry.chunk_len[3]);
    end
    crc_bytes = EXPANDED_LEN_WIDTH'(CRC_BYTES) << enc_integ_commit.entry.seg_log2;
    if (chunk_count_last != 2'd0) begin
      crc_bytes = crc_bytes << 2;
    end
    expanded_len = chunk_sum + crc_bytes;
    if (enc_integ_poison.mask_valid) begin
      expanded_len = expanded_len + EXPANDED_LEN_WIDTH'(POISON_MASK_BYTES + CRC_BYTES);
    end
  end

  assign codewords = CODEWORD_INDEX_WIDTH'((expanded_len_q + EXPANDED_LEN_WIDTH'(CODEWORD_DATA_BYTES -
                                                                                  1)) >> 6);

  always_ff @(posedge clk) begin
    if (commit_accept) begin
      seg_log2_q     <= enc_integ_commit.entry.seg_log2;
      chunk_len_q    <= enc_integ_commit.entry.chunk_len;
      last_chunk_q   <= chunk_count_last;
      poison_q       <= enc_integ_poison;
      sub_q          <= enc_integ_commit.entry.sub;
      start_stripe_q <= enc_integ_commit.entry.start_stripe;
      expanded_len_q <= expanded_len;
    end
    if (phase_q == WR_LOAD) begin
      codewords_q    <= codewords;
      data_stripes_q <= data_stripes(codewords);
    end
  end

  // Segment walk
  assign chunk_len_cur = chunk_len_q[chunk_index_q];
  assign seg_size_cur = (chunk_len_cur + ((CHUNK_LEN_WIDTH'(1) << seg_log2_q) - 1'b1)) >> seg_log2_q;
  assign beat_avail = OFFSET_WIDTH'(enc_integ_chunk.count) - beat_offset_q;
  assign piece_count_data = (CHUNK_LEN_WIDTH'(beat_avail) < seg_left_q) ?
      beat_avail : OFFSET_WIDTH'(seg_left_q);

  always_comb begin
    for (int lane = 0; lane < CHUNK_BEAT_BYTES; lane++) begin
      piece_keep[lane*8+:8] = (OFFSET_WIDTH'(lane) < piece_count_data) ? 8'hff : 8'h00;
    end
  end

  always_comb begin
    piece_valid   = 1'b0;
    piece_data    = '0;
    piece_count   = '0;
    piece_seg_end = 1'b0;
    crc_only      = 1'b0;
    beat_pop      = 1'b0;
    unique case (phase_q)
      WR_SEGMENT: begin
        if (seg_left_q == '0) begin
          crc_only = 1'b1;
        end else if (enc_integ_chunk_valid) begin
          piece_valid   = (beat_avail != '0);
          piece_data    = (enc_integ_chunk.data >> (8 * beat_offset_q)) & piece_keep;
          piece_count   = CHUNK_COUNT_WIDTH'(piece_count_data);
          piece_seg_end = (CHUNK_LEN_WIDTH'(piece_count_data) == seg_left_q);
          beat_pop      = (beat_avail == piece_count_data) && (pack_ready || beat_avail == '0);
        end
      end
      WR_CRC_EMIT: begin
        piece_valid = 1'b1;
        piece_data  = CHUNK_BEAT_BITS'(crc_value_q);
        piece_count = CHUNK_COUNT_WIDTH'(CRC_BYTES);
      end
      WR_MASK: begin
        piece_valid   = 1'b1;
        piece_data    = CHUNK_BEAT_BITS'(poison_q.mask);
        piece_count   = CHUNK_COUNT_WIDTH'(POISON_MASK_BYTES);
        piece_seg_end = 1'b1;
      end
      default: ;
    endcase
  end

  assign enc_integ_chunk_ready = beat_pop;
  assign piece_fire = piece_valid && pack_ready;
  assign crc_in_valid = crc_only || (piece_fire && (phase_q != WR_CRC_EMIT));
  assign seg_left_next = seg_left_q - CHUNK_LEN_WIDTH'(piece_count_data);
  assign seg_advance = (seg_index_q != ((2'd1 << seg_log2_q) - 2'd1));
  assign chunk_advance = (chunk_index_q != last_chunk_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q       <= WR_IDLE;
      chunk_index_q <= '0;
      seg_index_q   <= '0;
      seg_size_q    <= '0;
      chunk_left_q  <= '0;
      seg_left_q    <= '0;
      seg_open_q    <= 1'b0;
      in_mask_q     <= 1'b0;
      beat_offset_q <= '0;
    end else begin
      unique case (phase_q)
        WR_IDLE: begin
          if (commit_accept && (enc_integ_commit.entry.mode != MODE_ZERO)) begin
            phase_q       <= WR_LOAD;
            chunk_index_q <= '0;
            in_mask_q     <= 1'b0;
            beat_offset_q <= '0;
          end
        end
        WR_LOAD: phase_q <= WR_CHUNK;
        WR_CHUNK: begin
          seg_size_q   <= seg_size_cur;
          chunk_left_q <= chunk_len_cur;
          seg_left_q   <= min_len(seg_size_cur, chunk_len_cur);
          seg_index_q  <= '0;
          seg_open_q   <= 1'b0;
          phase_q      <= WR_SEGMENT;
        end
        WR_SEGMENT: begin
          if (crc_only) begin
            phase_q <= WR_CRC_WAIT;
          end else if (piece_fire) begin
            seg_left_q   <= seg_left_next;
            chunk_left_q <= chunk_left_q - CHUNK_LEN_WIDTH'(piece_count_data);
            seg_open_q   <= 1'b1;
            if (piece_seg_end) begin
              phase_q <= WR_CRC_WAIT;
            end
          end
          if (beat_pop) begin
            beat_offset_q <= '0;
          end else if (piece_fire) begin
            beat_offset_q <= beat_offset_q + piece_count_data;
          end
        end
        WR_CRC_WAIT: begin
          if (crc_out_valid) begin
            phase_q <= WR_CRC_EMIT;
          end
        end
        WR_CRC_EMIT: begin
          if (piece_fire) begin
            seg_open_q <= 1'b0;
            if (in_mask_q) begin
              phase_q <= WR_FLUSH;
            end else if (seg_advance) begin
              seg_index_q <= seg_index_q + 1'b1;
              seg_left_q  <= min_len(seg_size_q, chunk_left_q);
              phase_q     <= WR_SEGMENT;
            end else if (chunk_advance) begin
              chunk_index_q <= chunk_index_q + 1'b1;
              phase_q       <= WR_CHUNK;
            end else if (poison_q.mask_valid) begin
              phase_q <= WR_MASK;
            end else begin
              phase_q <= WR_FLUSH;
            end
          end
        end
        WR_MASK: begin
          if (piece_fire) begin
            in_mask_q <= 1'b1;
            phase_q   <= WR_CRC_WAIT;
          end
        end
        WR_FLUSH: begin
          if ((pack_fill_q == '0) || codeword_fire) begin
            phase_q <= WR_IDLE;
          end
        end
        default: phase_q <= WR_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (crc_out_valid) begin
      crc_value_q <= crc_out;
    end
  end

  rga_integ_crc crc (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(crc_in_valid),
      .in_data(piece_data),
      .in_count(piece_count),
      .in_first(!seg_open_q),
      .in_last(crc_only || piece_seg_end),
      .out_valid(crc_out_valid),
      .out_crc(crc_out)
  );

  // Codeword packer
  assign flush_request = (phase_q == WR_FLUSH) && (pack_fill_q != '0);
  assign pack_combined = pack_acc_q | (PACK_BITS'(piece_data) << (8 * pack_fill_q));
  assign pack_total = pack_fill_q + PACK_FILL_WIDTH'(piece_count);
  assign codeword_valid = flush_request ||
      (piece_valid && (pack_total >= PACK_FILL_WIDTH'(CODEWORD_DATA_BYTES)));
  assign pack_ready = codeword_ready;
  assign codeword_fire = codeword_valid && codeword_ready;

  assign codeword_side.sub = sub_q;
  assign codeword_side.start_stripe = start_stripe_q;
  assign codeword_side.data_stripes = data_stripes_q;
  assign codeword_side.first = (codeword_index_q == '0);
  assign codeword_side.last = (codeword_index_q == (codewords_q - 1'b1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_acc_q       <= '0;
      pack_fill_q      <= '0;
      codeword_index_q <= '0;
    end else begin
      if (flush_request) begin
        if (codeword_fire) begin
          pack_acc_q  <= '0;
          pack_fill_q <= '0;
        end
      end else if (piece_fire) begin
        if (codeword_fire) begin
          pack_acc_q  <= pack_combined >> CODEWORD_BITS;
          pack_fill_q <= pack_total - PACK_FILL_WIDTH'(CODEWORD_DATA_BYTES);
        end else begin
          pack_acc_q  <= pack_combined;
          pack_fill_q <= pack_total;
        end
      end
      if (codeword_fire) begin
        codeword_index_q <= codeword_side.last ? '0 : codeword_index_q + 1'b1;
      end
    end
  end

  rga_integ_rsenc #(
      .side_t(codeword_side_t)
  ) rsenc (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(codeword_valid),
      .in_ready(codeword_ready),
      .in_message(pack_combined[CODEWORD_BITS-1:0]),
      .in_side(codeword_side),
      .out_valid(rsenc_valid),
      .out_ready(rsenc_ready),
      .out_message(rsenc_message),
      .out_check(rsenc_check),
      .out_side(rsenc_side)
  );

  rga_integ_wr_stripe stripe (
      .clk(clk),
      .rst_n(rst_n),
      .rsenc_stripe_valid(rsenc_valid),
      .rsenc_stripe_ready(rsenc_ready),
      .rsenc_stripe_message(rsenc_message),
      .rsenc_stripe_check(rsenc_check),
      .rsenc_stripe_side(rsenc_side),
      .stripe_chan_valid(integ_chan_write_valid),
      .stripe_chan_ready(integ_chan_write_ready),
      .stripe_chan_write(stripe_out)
  );

  assign integ_chan_write = stripe_out.write;
  assign integ_chan_write_sub = stripe_out.sub;

endmodule
