// LZ4 block sizes and sequence records for one token stream
// Beats are followed in order, counting literals since the last match. Each match
// closes a sequence, and so does the end of every LZ4 block (CHUNK_BEATS beats). A
// closed sequence gets its token and literal-length extension written to record bank
// (index mod 2) at the beat where the sequence started, so the serializer finds it by
// beat address, and its bytes are added to the size of the block.
module rga_enc_size
  import rga_pkg::*;
  import rga_enc_pkg::*;
#(
    parameter int unsigned CHUNK_BEATS = BEATS_PER_PAGE
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic                                                rx_size_valid,
    input  lz_lane_t    [     LANES-1:0]                        rx_size_lanes,
    input  logic        [BEAT_WIDTH-1:0]                        rx_size_beat,
    input  logic        [SLOT_WIDTH-1:0]                        rx_size_slot,
    output logic        [           1:0]                        size_ram_write,
    output logic        [           1:0][BUFFER_ADDR_WIDTH-1:0] size_ram_addr,
    output seq_record_t [           1:0]                        size_ram_wdata,
    output logic                                                size_top_valid,
    output logic        [SLOT_WIDTH-1:0]                        size_top_slot,
    output logic        [           1:0]                        size_top_chunk,
    output chunk_len_t                                          size_top_bytes
);

  localparam int unsigned CHUNK_BITS = $clog2(CHUNK_BEATS);
  localparam int unsigned COUNT_WIDTH = 4;
  localparam int unsigned LANE_INDEX_WIDTH = 3;
  localparam int unsigned QUOTIENT_WIDTH = 5;
  localparam int unsigned RECIPROCAL_WIDTH = 21;

  // Stream state across beats
  chunk_len_t                                    run_q;
  logic                                          tail_end_q;
  logic                                          parity_q;
  logic       [ BEAT_WIDTH-1:0]                  seq_beat_q;

  // Lane decode
  logic       [      LANES-1:0]                  lane_literal;
  logic       [      LANES-1:0]                  lane_match;
  logic       [      LANES-1:0]                  lane_start;
  logic       [        LANES:0][COUNT_WIDTH-1:0] literal_prefix;
  logic       [        LANES:0][COUNT_WIDTH-1:0] start_prefix;
  logic       [COUNT_WIDTH-1:0]                  literal_running;
  logic       [COUNT_WIDTH-1:0]                  start_running;
  logic                                          chunk_first;
  logic                                          chunk_last;
  logic                                          page_first;

  always_comb begin
    chunk_first = (rx_size_beat[CHUNK_BITS-1:0] == '0);
    chunk_last = (rx_size_beat[CHUNK_BITS-1:0] == '1);
    page_first = (rx_size_beat == '0);
    literal_running = '0;
    start_running = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      lane_literal[lane] = (rx_size_lanes[lane].kind == LANE_LITERAL);
      lane_match[lane]   = (rx_size_lanes[lane].kind == LANE_MATCH);
      if (lane == 0) begin
        lane_start[lane] = (rx_size_lanes[lane].kind != LANE_COVERED) && (chunk_first || tail_end_q);
      end else begin
        lane_start[lane] = (rx_size_lanes[lane].kind != LANE_COVERED) && !lane_literal[lane-1];
      end
      literal_prefix[lane] = literal_running;
      start_prefix[lane] = start_running;
      literal_running = literal_running + COUNT_WIDTH'(lane_literal[lane]);
      start_running = start_running + COUNT_WIDTH'(lane_start[lane]);
    end
    literal_prefix[LANES] = literal_running;
    start_prefix[LANES]   = start_running;
  end

  // First and second match of the beat
  logic [                 1:0] match_count;
  logic [LANE_INDEX_WIDTH-1:0] first_lane;
  logic [LANE_INDEX_WIDTH-1:0] second_lane;
  logic [LANE_INDEX_WIDTH-1:0] last_lane;

  always_comb begin
    match_count = '0;
    first_lane  = '0;
    second_lane = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane_match[lane]) begin
        if (match_count == 2'd0) begin
          first_lane = LANE_INDEX_WIDTH'(lane);
        end else if (match_count == 2'd1) begin
          second_lane = LANE_INDEX_WIDTH'(lane);
        end
        if (match_count != 2'd3) begin
          match_count = match_count + 2'd1;
        end
      end
    end
    last_lane = (match_count == 2'd2) ? second_lane : first_lane;
  end

  // Literal lengths and record placement
  chunk_len_t run_in;
  chunk_len_t run_after;
  chunk_len_t ll_first;
  chunk_len_t ll_second;
  logic parity_in;
  logic parity_after;
  logic started_first;
  logic any_start;
  logic parity_first;
  logic [BEAT_WIDTH-1:0] beat_final;

  always_comb begin
    run_in = chunk_first ? '0 : run_q;
    ll_first = run_in + CHUNK_LEN_WIDTH'(literal_prefix[first_lane]);
    ll_second = CHUNK_LEN_WIDTH'(literal_prefix[second_lane] - literal_prefix[first_lane]);
    if (match_count != 2'd0) begin
      run_after = CHUNK_LEN_WIDTH'(literal_prefix[LANES] - literal_prefix[last_lane]);
    end else begin
      run_after = run_in + CHUNK_LEN_WIDTH'(literal_prefix[LANES]);
    end
    parity_in = page_first ? 1'b0 : parity_q;
    parity_after = parity_in ^ start_prefix[LANES][0];
    started_first = (start_prefix[{1'b0, first_lane}+4'd1] != '0);
    any_start = (start_prefix[LANES] != '0);
    parity_first = started_first ? parity_in : !parity_in;
    beat_final = any_start ? rx_size_beat : seq_beat_q;
  end

  // Stage 1 registers
  logic                                              valid_s1;
  logic       [ SLOT_WIDTH-1:0]                      slot_s1;
  logic                                              chunk_last_s1;
  logic       [            1:0]                      chunk_s1;
  logic       [            1:0]                      port_valid_s1;
  logic       [            1:0]                      port_match_s1;
  chunk_len_t [            1:0]                      port_ll_s1;
  logic       [            1:0][MATCH_LEN_WIDTH-1:0] port_ml_s1;
  logic       [            1:0][     BEAT_WIDTH-1:0] port_beat_s1;
  logic                                              bank_first_s1;
  logic       [COUNT_WIDTH-1:0]                      literal_total_s1;
  logic       [            1:0]                      match_count_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1   <= 1'b0;
      run_q      <= '0;
      tail_end_q <= 1'b0;
      parity_q   <= 1'b0;
      seq_beat_q <= '0;
    end else begin
      valid_s1 <= rx_size_valid;
      if (rx_size_valid) begin
        run_q      <= chunk_last ? '0 : run_after;
        tail_end_q <= !lane_literal[LANES-1];
        parity_q   <= parity_after;
        seq_beat_q <= beat_final;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rx_size_valid) begin
      slot_s1 <= rx_size_slot;
      chunk_last_s1 <= chunk_last;
      chunk_s1 <= rx_size_beat[BEAT_WIDTH-1-:2];
      literal_total_s1 <= literal_prefix[LANES];
      match_count_s1 <= match_count;
      bank_first_s1 <= (match_count != 2'd0) ? parity_first : !parity_after;

      port_valid_s1[0] <= (match_count != 2'd0) || chunk_last;
      port_match_s1[0] <= (match_count != 2'd0);
      port_ll_s1[0] <= (match_count != 2'd0) ? ll_first : run_after;
      port_ml_s1[0] <= rx_size_lanes[first_lane].match_len;
      port_beat_s1[0]  <= (match_count != 2'd0) ?
          (started_first ? rx_size_beat : seq_beat_q) : beat_final;

      port_valid_s1[1] <= (match_count == 2'd2) || ((match_count == 2'd1) && chunk_last);
      port_match_s1[1] <= (match_count == 2'd2);
      port_ll_s1[1] <= (match_count == 2'd2) ? ll_second : run_after;
      port_ml_s1[1] <= rx_size_lanes[second_lane].match_len;
      port_beat_s1[1] <= (match_count == 2'd2) ? rx_size_beat : beat_final;
    end
  end

  // Extension count by reciprocal multiply, floor(x/255) = ((x+1)*257) >> 16 below 4096
  logic [1:0]                       long_literals;
  logic [1:0][ CHUNK_LEN_WIDTH-1:0] ext_excess;
  logic [1:0][  QUOTIENT_WIDTH-1:0] ext_quotient;
  logic [1:0][RECIPROCAL_WIDTH-1:0] ext_product;

  always_comb begin
    for (int port = 0; port < 2; port++) begin
      long_literals[port] = (port_ll_s1[port] >= CHUNK_LEN_WIDTH'(LZ4_NIBBLE_MAX));
      ext_excess[port] = port_ll_s1[port] - CHUNK_LEN_WIDTH'(LZ4_NIBBLE_MAX);
      ext_product[port] = (RECIPROCAL_WIDTH'(ext_excess[port]) + 1'b1) * RECIPROCAL_WIDTH'(257);
      ext_quotient[port] = ext_product[port][RECIPROCAL_WIDTH-1-:QUOTIENT_WIDTH];
    end
  end

  // Stage 2 registers
  logic                                        valid_s2;
  logic [ SLOT_WIDTH-1:0]                      slot_s2;
  logic                                        chunk_last_s2;
  logic [            1:0]                      chunk_s2;
  logic [            1:0]                      port_valid_s2;
  logic [            1:0]                      port_long_s2;
  logic [            1:0][CHUNK_LEN_WIDTH-1:0] port_excess_s2;
  logic [            1:0][ QUOTIENT_WIDTH-1:0] port_quotient_s2;
  logic [            1:0][                3:0] port_ll_nibble_s2;
  logic [            1:0][                3:0] port_ml_nibble_s2;
  logic [            1:0]                      port_ml_ext_s2;
  logic [            1:0][     BEAT_WIDTH-1:0] port_beat_s2;
  logic                                        bank_first_s2;
  logic [COUNT_WIDTH-1:0]                      literal_total_s2;
  logic [            1:0]                      match_count_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      slot_s2          <= slot_s1;
      chunk_last_s2    <= chunk_last_s1;
      chunk_s2         <= chunk_s1;
      port_valid_s2    <= port_valid_s1;
      port_long_s2     <= long_literals;
      port_excess_s2   <= ext_excess;
      port_quotient_s2 <= ext_quotient;
      port_beat_s2     <= port_beat_s1;
      bank_first_s2    <= bank_first_s1;
      literal_total_s2 <= literal_total_s1;
      match_count_s2   <= match_count_s1;
      for (int port = 0; port < 2; port++) begin
        port_ll_nibble_s2[port] <= long_literals[port] ? 4'hf : port_ll_s1[port][3:0];
        if (!port_match_s1[port]) begin
          port_ml_nibble_s2[port] <= 4'h0;
          port_ml_ext_s2[port]    <= 1'b0;
        end else if (port_ml_s1[port] >= MATCH_LEN_WIDTH'(ML_EXT_MIN)) begin
          port_ml_nibble_s2[port] <= 4'hf;
          port_ml_ext_s2[port]    <= 1'b1;
        end else begin
          port_ml_nibble_s2[port] <= 4'(port_ml_s1[port] - MATCH_LEN_WIDTH'(MATCH_MIN));
          port_ml_ext_s2[port]    <= 1'b0;
        end
      end
    end
  end

  // Records and beat bytes
  seq_record_t [1:0] port_record;
  logic [1:0][CHUNK_LEN_WIDTH-1:0] ext_remainder;
  chunk_len_t beat_bytes;

  always_comb begin
    for (int port = 0; port < 2; port++) begin
      ext_remainder[port] = port_excess_s2[port] - {port_quotient_s2[port], 8'd0} +
          CHUNK_LEN_WIDTH'(port_quotient_s2[port]);
      port_record[port].token = {port_ll_nibble_s2[port], port_ml_nibble_s2[port]};
      port_record[port].ext_count = port_long_s2[port] ? port_quotient_s2[port] + 1'b1 : '0;
      port_record[port].ext_last = ext_remainder[port][7:0];
    end
    beat_bytes = CHUNK_LEN_WIDTH'(literal_total_s2) + CHUNK_LEN_WIDTH'({match_count_s2, 1'b0});
    for (int port = 0; port < 2; port++) begin
      if (port_valid_s2[port]) begin
        beat_bytes = beat_bytes + 1'b1 + CHUNK_LEN_WIDTH'(port_record[port].ext_count) +
            CHUNK_LEN_WIDTH'(port_ml_ext_s2[port]);
      end
    end
  end

  // Stage 3 record writes and block size
  logic                        valid_s3;
  logic       [SLOT_WIDTH-1:0] slot_s3;
  logic                        chunk_last_s3;
  logic       [           1:0] chunk_s3;
  chunk_len_t                  beat_bytes_s3;
  chunk_len_t                  size_sum_q;
  chunk_len_t                  size_total;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3       <= 1'b0;
      size_ram_write <= '0;
      size_sum_q     <= '0;
      size_top_valid <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
      size_ram_write[0] <= valid_s2 &&
          ((port_valid_s2[0] && !bank_first_s2) || (port_valid_s2[1] && bank_first_s2));
      size_ram_write[1] <= valid_s2 &&
          ((port_valid_s2[0] && bank_first_s2) || (port_valid_s2[1] && !bank_first_s2));
      if (valid_s3) begin
        size_sum_q <= chunk_last_s3 ? '0 : size_total;
      end
      size_top_valid <= valid_s3 && chunk_last_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      slot_s3       <= slot_s2;
      chunk_last_s3 <= chunk_last_s2;
      chunk_s3      <= chunk_s2;
      beat_bytes_s3 <= beat_bytes;
      for (int bank = 0; bank < 2; bank++) begin
        if (bank_first_s2 == bank[0]) begin
          size_ram_addr[bank]  <= {slot_s2, port_beat_s2[0]};
          size_ram_wdata[bank] <= port_record[0];
        end else begin
          size_ram_addr[bank]  <= {slot_s2, port_beat_s2[1]};
          size_ram_wdata[bank] <= port_record[1];
        end
      end
    end
    if (valid_s3 && chunk_last_s3) begin
      size_top_slot  <= slot_s3;
      size_top_chunk <= chunk_s3;
      size_top_bytes <= size_total;
    end
  end

  assign size_total = size_sum_q + beat_bytes_s3;

endmodule
