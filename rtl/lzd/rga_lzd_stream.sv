// LZ4 decoder stream buffer
//
// Compressed bytes are written into a 512-byte circular buffer at their stream
// position. Every cycle the buffer is summarized into one header record per
// position, as if a token started there, so the parser can step from token to
// token with one table read and one add per sequence.
module rga_lzd_stream
  import rga_lzd_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  job_stream_clear,
    input  logic                                  in_stream_write,
    input  rga_pkg::dec_beat_t                    in_stream_beat,
    output byte_t              [STREAM_BYTES-1:0] stream_data,
    output lzd_head_t          [STREAM_BYTES-1:0] stream_parse_head_hd,
    output pos_t                                  stream_write_pos,
    output pos_t                                  stream_parse_write_pos_hd,
    output logic                                  stream_parse_total_known_hd,
    output pos_t                                  stream_total_pos,
    output logic               [    SEGMENTS-1:0] stream_seg_end_valid,
    output pos_t               [    SEGMENTS-1:0] stream_seg_end_pos
);

  byte_t [BEAT_BYTES-1:0] beat_bytes;
  byte_t [BEAT_BYTES-1:0] beat_rotated;
  pos_t beat_end_pos;
  logic total_known;

  assign beat_bytes   = in_stream_beat.data;
  assign beat_end_pos = stream_write_pos + pos_t'(in_stream_beat.count);

  // Rotate the beat to its place modulo the beat width
  always_comb begin
    for (int lane = 0; lane < BEAT_BYTES; lane++) begin
      beat_rotated[lane] = beat_bytes[BEAT_INDEX_WIDTH'(lane - int'(stream_write_pos[BEAT_INDEX_WIDTH-1:0]))];
    end
  end

  // Buffer bytes
  always_ff @(posedge clk) begin
    for (int slot = 0; slot < STREAM_BYTES; slot++) begin
      if (in_stream_write && (STREAM_INDEX_WIDTH'(slot - int'(stream_write_pos[STREAM_INDEX_WIDTH-1:0]))
                              < STREAM_INDEX_WIDTH'(in_stream_beat.count))
          && (in_stream_beat.count != '0)) begin
        stream_data[slot] <= beat_rotated[slot%BEAT_BYTES];
      end
    end
  end

  // Write pointer, stream end and segment ends
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_write_pos <= '0;
      total_known <= 1'b0;
      stream_total_pos <= '0;
      stream_seg_end_valid <= '0;
      stream_seg_end_pos <= '0;
    end else if (job_stream_clear) begin
      stream_write_pos <= '0;
      total_known <= 1'b0;
      stream_total_pos <= '0;
      stream_seg_end_valid <= '0;
      stream_seg_end_pos <= '0;
    end else if (in_stream_write) begin
      stream_write_pos <= beat_end_pos;
      if (in_stream_beat.chunk_last) begin
        total_known <= 1'b1;
        stream_total_pos <= beat_end_pos;
      end
      if (in_stream_beat.seg_last) begin
        stream_seg_end_valid[in_stream_beat.seg] <= 1'b1;
        stream_seg_end_pos[in_stream_beat.seg]   <= beat_end_pos;
      end
    end
  end

  // Header summaries, recomputed every cycle so that a summary is never older
  // than its bytes, even in the first cycle of a job
  always_ff @(posedge clk) begin
    for (int slot = 0; slot < STREAM_BYTES; slot++) begin
      stream_parse_head_hd[slot] <=
          summarize(stream_data[slot], stream_data[(slot+1)%STREAM_BYTES]);
    end
  end

  // The summaries describe the buffer as it was one cycle ago
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_parse_write_pos_hd   <= '0;
      stream_parse_total_known_hd <= 1'b0;
    end else if (job_stream_clear) begin
      stream_parse_write_pos_hd   <= '0;
      stream_parse_total_known_hd <= 1'b0;
    end else begin
      stream_parse_write_pos_hd   <= stream_write_pos;
      stream_parse_total_known_hd <= total_known;
    end
  end

  function automatic lzd_head_t summarize(input byte_t token, input byte_t extension);
    lzd_head_t head;
    logic [8:0] literal_len;
    head.literal_ext = (token[7:4] == 4'hf);
    head.match_ext = (token[3:0] == 4'hf);
    head.match_nibble = token[3:0];
    literal_len = head.literal_ext ? 9'd15 + {1'b0, extension} : {5'd0, token[7:4]};
    head.literal_len = literal_len;
    head.long_literals = head.literal_ext && (literal_len >= 9'(LONG_LITERALS));
    head.open_literals = head.literal_ext && (literal_len >= 9'(OPEN_LITERALS));
    head.multi_ext = head.literal_ext && (extension == 8'hff);
    head.seq_len = 8'(literal_len) + 8'd3 + 8'(head.literal_ext) + 8'(head.match_ext);
    return head;
  endfunction

endmodule
