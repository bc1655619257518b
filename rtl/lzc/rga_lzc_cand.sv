// Match candidate per lane for both streams: the shortest distance whose
// column matches the 8 bytes from the lane, looking into the next beat, or
// failing that the shortest one that matches at least 5 bytes. The 1 KB
// stream takes it only when it stays inside the lane's own 1 KB chunk; no
// longer distance can then qualify, because the shortest one does not.
module rga_lzc_cand
  import rga_lzc_pkg::*;
(
    input  logic                             clk,
    input  logic                             pipe_advance,
    input  beat_info_t                       beat_info_s8,
    input  near_hits_t                       near_hits_s8,
    input  near_hits_t                       near_hits_s7,
    input  logic       [LOOKAHEAD_LANES-1:0] far_hits_s8,
    input  dist_t                            far_dist_s8,
    output cand_t      [          LANES-1:0] cand_4k_s10,
    output cand_t      [          LANES-1:0] cand_1k_s10
);

  localparam int unsigned CHUNK_OFFSET_WIDTH = $clog2(rga_pkg::CHUNK_1K_BYTES);

  // Column matrix over the beat and its lookahead
  logic [LOOKAHEAD_LANES-1:0][COLUMNS-1:0] column_hits_s8;

  for (genvar row = 0; row < LOOKAHEAD_LANES; row++) begin : g_row
    if (row < LANES) begin : g_own
      assign column_hits_s8[row] = {far_hits_s8[row], near_hits_s8[row]};
    end else begin : g_next
      assign column_hits_s8[row] = {far_hits_s8[row], near_hits_s7[row-LANES]};
    end
  end

  // Shortest distance matching all 8 bytes, and the shortest matching the
  // first 5, 6 and 7
  localparam int unsigned SHORT_RUNS = LANES - PARSE_MIN_LEN;

  logic [LANES-1:0][COLUMNS-1:0] run_columns_s8;
  logic [LANES-1:0][SHORT_RUNS-1:0][COLUMNS-1:0] short_columns_s8;
  logic [LANES-1:0] long_found_s8;
  logic [LANES-1:0][COLUMN_WIDTH-1:0] long_column_s8;
  logic [LANES-1:0] short_found_s8;
  logic [LANES-1:0][COLUMN_WIDTH-1:0] short_column_s8;
  logic [LANES-1:0] run_found_s8;
  logic [LANES-1:0][COLUMN_WIDTH-1:0] run_column_s8;
  logic [LANES-1:0][CAND_LEN_WIDTH-1:0] run_len_s8;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    always_comb begin
      logic [COLUMNS-1:0] running;
      running = '1;
      short_columns_s8[lane] = '0;
      for (int offset = 0; offset < LANES; offset++) begin
        running = running & column_hits_s8[lane+offset];
        if (offset >= PARSE_MIN_LEN - 1 && offset < LANES - 1) begin
          short_columns_s8[lane][offset-(PARSE_MIN_LEN-1)] = running;
        end
      end
      run_columns_s8[lane] = running;
    end

    rga_lzc_first #(
        .WIDTH(COLUMNS)
    ) shortest (
        .first_bits (run_columns_s8[lane]),
        .first_found(long_found_s8[lane]),
        .first_index(long_column_s8[lane])
    );

    rga_lzc_first #(
        .WIDTH(COLUMNS)
    ) shortest_short (
        .first_bits (short_columns_s8[lane][0]),
        .first_found(short_found_s8[lane]),
        .first_index(short_column_s8[lane])
    );

    // Length of the short candidate: how many of the longer runs its column
    // is also in
    always_comb begin
      run_len_s8[lane] = CAND_LEN_WIDTH'(PARSE_MIN_LEN);
      for (int extra = 1; extra < SHORT_RUNS; extra++) begin
        if (short_columns_s8[lane][extra][short_column_s8[lane]]) begin
          run_len_s8[lane] = CAND_LEN_WIDTH'(PARSE_MIN_LEN + extra);
        end
      end
      if (long_found_s8[lane]) begin
        run_len_s8[lane] = CAND_LEN_WIDTH'(LANES);
      end
    end

    assign run_found_s8[lane] = long_found_s8[lane] || short_found_s8[lane];
    assign run_column_s8[lane] = long_found_s8[lane] ? long_column_s8[lane] : short_column_s8[lane];
  end

  logic [LANES-1:0] run_found_s9;
  logic [LANES-1:0][COLUMN_WIDTH-1:0] run_column_s9;
  logic [LANES-1:0][CAND_LEN_WIDTH-1:0] run_len_s9;
  dist_t far_dist_s9;
  beat_info_t beat_info_s9;

  always_ff @(posedge clk) begin
    if (pipe_advance) begin
      run_found_s9  <= run_found_s8;
      run_column_s9 <= run_column_s8;
      run_len_s9    <= run_len_s8;
      far_dist_s9   <= far_dist_s8;
      beat_info_s9  <= beat_info_s8;
    end
  end

  // Distance and the 1 KB bound
  cand_t [LANES-1:0] cand_4k_s9;
  cand_t [LANES-1:0] cand_1k_s9;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [CHUNK_OFFSET_WIDTH-1:0] chunk_offset;
      dist_t distance;
      chunk_offset = {
        beat_info_s9.beat[CHUNK_OFFSET_WIDTH-LANE_INDEX_WIDTH-1:0], LANE_INDEX_WIDTH'(lane)
      };
      distance = (run_column_s9[lane] == column_t'(FAR_COLUMN)) ? far_dist_s9
          : dist_t'(run_column_s9[lane]) + 1'b1;
      cand_4k_s9[lane] = '0;
      cand_1k_s9[lane] = '0;
      if (run_found_s9[lane]) begin
        cand_4k_s9[lane] = '{
            len: run_len_s9[lane],
            distance: distance,
            column: run_column_s9[lane]
        };
        if ({1'b0, distance} <= (rga_pkg::MATCH_DIST_WIDTH + 1)'(chunk_offset)) begin
          cand_1k_s9[lane] = cand_4k_s9[lane];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_advance) begin
      cand_4k_s10 <= cand_4k_s9;
      cand_1k_s10 <= cand_1k_s9;
    end
  end

endmodule
