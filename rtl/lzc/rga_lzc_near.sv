// Near window: the last 256 page bytes in a shift register, compared
// exhaustively against each new beat. Bit [lane][d-1] of the result is set
// when the lane's byte equals the byte d positions earlier in the same page.
module rga_lzc_near
  import rga_lzc_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             pipe_advance,
    input  logic                             beat_valid_s6,
    input  logic                             beat_first_s6,
    input  logic       [BEAT_DATA_WIDTH-1:0] beat_data_s6,
    output near_hits_t                       near_hits_s7
);

  // Byte i of the window sits i + 1 positions before lane 0 of the current beat
  logic [NEAR_DISTANCES-1:0][7:0] window_byte;
  logic [NEAR_DISTANCES-1:0] window_valid;
  logic [LANES-1:0][7:0] beat_reversed;
  logic window_enable;
  near_hits_t near_hits;

  assign window_enable = pipe_advance && beat_valid_s6;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      beat_reversed[lane] = beat_data_s6[8*(LANES-1-lane)+:8];
    end
  end

  // Window shift
  always_ff @(posedge clk) begin
    if (window_enable) begin
      window_byte <= {window_byte[NEAR_DISTANCES-LANES-1:0], beat_reversed};
    end
  end

  // Bytes from the previous page never match
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_valid <= '0;
    end else if (window_enable) begin
      window_valid <= {
        window_valid[NEAR_DISTANCES-LANES-1:0] & {(NEAR_DISTANCES - LANES) {!beat_first_s6}},
        {LANES{1'b1}}
      };
    end
  end

  // Exhaustive compare
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int distance = 1; distance <= NEAR_DISTANCES; distance++) begin
        if (distance <= lane) begin
          near_hits[lane][distance-1] = beat_data_s6[8*lane+:8]
              == beat_data_s6[8*(lane-distance)+:8];
        end else begin
          near_hits[lane][distance-1] = beat_data_s6[8*lane+:8]
              == window_byte[distance-lane-1] && window_valid[distance-lane-1] && !beat_first_s6;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_advance) begin
      near_hits_s7 <= near_hits;
    end
  end

endmodule
