// LZ4 serializer lanes: one buffered beat of tokens into one byte packet per cycle
// Each lane becomes its bytes: the sequence header (token and literal-length
// extension, taken from the record of the sequence that starts there), then the
// literal, or the offset and match-length extension of a match. Lane lengths are
// summed into offsets, and every lane is shifted into place in a 32-byte packet.
// Raw pages pass their eight data bytes through unchanged.
module rga_enc_pack
  import rga_pkg::*;
  import rga_enc_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    scan_pack_enable,
    input  logic                                    scan_pack_valid,
    input  logic                                    scan_pack_raw,
    input  logic                                    scan_pack_chunk_first,
    input  logic                                    scan_pack_page_first,
    input  byte_flags_t                             scan_pack_flags,
    input  logic        [LZC_BYTES_PER_CYCLE*8-1:0] scan_pack_data,
    input  lz_lane_t    [                LANES-1:0] scan_pack_lanes,
    input  seq_record_t [                      1:0] scan_pack_records,
    output logic                                    pack_ring_valid,
    output logic        [       PACKET_BYTES*8-1:0] pack_ring_data,
    output logic        [   PACKET_COUNT_WIDTH-1:0] pack_ring_count,
    output byte_flags_t                             pack_ring_flags
);

  localparam int unsigned BODY_BYTES = 3;
  localparam int unsigned BODY_LEN_WIDTH = 2;

  // Stream state across beats
  logic tail_end_q;
  logic parity_q;

  // Lane headers and bodies
  logic [LANES-1:0] lane_start;
  logic [3:0] start_running;
  logic start_parity;
  logic parity_in;
  seq_record_t [LANES-1:0] lane_record;
  logic [LANES-1:0][BODY_LEN_WIDTH-1:0] body_len;
  logic [LANES-1:0][BODY_BYTES-1:0][7:0] body_bytes;

  always_comb begin
    parity_in = scan_pack_page_first ? 1'b0 : parity_q;
    start_running = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane == 0) begin
        lane_start[lane] = (scan_pack_lanes[lane].kind != LANE_COVERED) &&
            (scan_pack_chunk_first || tail_end_q);
      end else begin
        lane_start[lane] = (scan_pack_lanes[lane].kind != LANE_COVERED) &&
            (scan_pack_lanes[lane-1].kind != LANE_LITERAL);
      end
      lane_start[lane] = lane_start[lane] && !scan_pack_raw;
      lane_record[lane] = scan_pack_records[parity_in^start_running[0]];
      start_running = start_running + 4'(lane_start[lane]);

      body_bytes[lane] = '0;
      if (scan_pack_raw || (scan_pack_lanes[lane].kind == LANE_LITERAL)) begin
        body_len[lane] = 2'd1;
        body_bytes[lane][0] = scan_pack_data[8*lane+:8];
      end else if (scan_pack_lanes[lane].kind == LANE_MATCH) begin
        body_bytes[lane][0] = scan_pack_lanes[lane].match_dist[7:0];
        body_bytes[lane][1] = 8'(scan_pack_lanes[lane].match_dist[MATCH_DIST_WIDTH-1:8]);
        if (scan_pack_lanes[lane].match_len >= MATCH_LEN_WIDTH'(ML_EXT_MIN)) begin
          body_len[lane] = 2'd3;
          body_bytes[lane][2] = 8'(scan_pack_lanes[lane].match_len - MATCH_LEN_WIDTH'(ML_EXT_MIN));
        end else begin
          body_len[lane] = 2'd2;
        end
      end else begin
        body_len[lane] = 2'd0;
      end
    end
    start_parity = start_running[0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_end_q <= 1'b0;
      parity_q   <= 1'b0;
    end else if (scan_pack_enable && scan_pack_valid) begin
      tail_end_q <= (scan_pack_lanes[LANES-1].kind != LANE_LITERAL);
      parity_q   <= parity_in ^ start_parity;
    end
  end

  // Stage 1 registers
  logic                                             valid_s1;
  byte_flags_t                                      flags_s1;
  logic        [LANES-1:0]                          header_s1;
  seq_record_t [LANES-1:0]                          record_s1;
  logic        [LANES-1:0][BODY_LEN_WIDTH-1:0]      body_len_s1;
  logic        [LANES-1:0][    BODY_BYTES-1:0][7:0] body_bytes_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else if (scan_pack_enable) begin
      valid_s1 <= scan_pack_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (scan_pack_enable && scan_pack_valid) begin
      flags_s1      <= scan_pack_flags;
      header_s1     <= lane_start;
      record_s1     <= lane_record;
      body_len_s1   <= body_len;
      body_bytes_s1 <= body_bytes;
    end
  end

  // Lane vectors and offsets
  logic [LANES-1:0][LANE_LEN_WIDTH-1:0] lane_len;
  logic [LANES-1:0][LANE_LEN_WIDTH-1:0] header_len;
  logic [LANES-1:0][PACKET_COUNT_WIDTH-1:0] lane_offset;
  logic [PACKET_COUNT_WIDTH-1:0] offset_running;
  logic [LANES-1:0][LANE_VECTOR_BYTES-1:0][7:0] lane_vector;

  always_comb begin
    offset_running = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      header_len[lane] = header_s1[lane] ? LANE_LEN_WIDTH'(record_s1[lane].ext_count) + 1'b1 : '0;
      lane_len[lane] = header_len[lane] + LANE_LEN_WIDTH'(body_len_s1[lane]);
      lane_offset[lane] = offset_running;
      offset_running = offset_running + PACKET_COUNT_WIDTH'(lane_len[lane]);
      for (int index = 0; index < LANE_VECTOR_BYTES; index++) begin
        lane_vector[lane][index] = 8'h00;
        if (header_s1[lane] && (index == 0)) begin
          lane_vector[lane][index] = record_s1[lane].token;
        end else if (header_s1[lane] && (LANE_LEN_WIDTH'(index) < LANE_LEN_WIDTH'(record_s1[lane].ext_count))) begin
          lane_vector[lane][index] = 8'hff;
        end else if (header_s1[lane] && (LANE_LEN_WIDTH'(index) == LANE_LEN_WIDTH'(record_s1[lane].ext_count))) begin
          lane_vector[lane][index] = record_s1[lane].ext_last;
        end else begin
          for (int body = 0; body < BODY_BYTES; body++) begin
            if ((LANE_LEN_WIDTH'(index) == header_len[lane] + LANE_LEN_WIDTH'(body)) &&
                (BODY_LEN_WIDTH'(body) < body_len_s1[lane])) begin
              lane_vector[lane][index] = body_bytes_s1[lane][body];
            end
          end
        end
      end
    end
  end

  // Stage 2 registers
  logic                                                              valid_s2;
  byte_flags_t                                                       flags_s2;
  logic        [             LANES-1:0][ LANE_VECTOR_BYTES-1:0][7:0] vector_s2;
  logic        [             LANES-1:0][PACKET_COUNT_WIDTH-1:0]      offset_s2;
  logic        [PACKET_COUNT_WIDTH-1:0]                              count_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else if (scan_pack_enable) begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (scan_pack_enable && valid_s1) begin
      flags_s2  <= flags_s1;
      vector_s2 <= lane_vector;
      offset_s2 <= lane_offset;
      count_s2  <= offset_running;
    end
  end

  // Shift lanes into the packet
  logic [PACKET_BYTES*8-1:0] packet;

  always_comb begin
    packet = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      packet = packet | ((PACKET_BYTES * 8)'(vector_s2[lane]) << {offset_s2[lane], 3'b000});
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_ring_valid <= 1'b0;
    end else if (scan_pack_enable) begin
      pack_ring_valid <= valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (scan_pack_enable && valid_s2) begin
      pack_ring_data  <= packet;
      pack_ring_count <= count_s2;
      pack_ring_flags <= flags_s2;
    end
  end

endmodule
