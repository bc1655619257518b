// CRC-32C (Castagnoli, reflected) over up to 16 bytes per cycle, one segment
// at a time. Each piece is right-aligned so its leading zero lanes drop out,
// and the running state is folded into the lanes where the piece starts. A
// segment's CRC leaves three cycles after its last piece.
module rga_integ_crc
  import rga_integ_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         in_valid,
    input  logic [  CHUNK_BEAT_BITS-1:0] in_data,
    input  logic [CHUNK_COUNT_WIDTH-1:0] in_count,
    input  logic                         in_first,
    input  logic                         in_last,
    output logic                         out_valid,
    output logic [                 31:0] out_crc
);

  localparam int unsigned LANES = CHUNK_BEAT_BYTES;

  logic [CHUNK_BEAT_BITS-1:0] lane_keep;
  logic [CHUNK_BEAT_BITS-1:0] aligned_s0;

  logic valid_s1;
  logic first_s1;
  logic last_s1;
  logic [CHUNK_COUNT_WIDTH-1:0] count_s1;
  logic [CHUNK_BEAT_BITS-1:0] aligned_s1;

  logic valid_s2;
  logic first_s2;
  logic last_s2;
  logic [CHUNK_COUNT_WIDTH-1:0] count_s2;
  logic [31:0] data_term_s2;

  logic [31:0] state_q;
  logic [31:0] state_start;
  logic [CHUNK_BEAT_BITS-1:0] state_placed;
  logic [31:0] state_carried;
  logic [31:0] state_next;

  function automatic logic [31:0] narrow_tree(input logic [CHUNK_BEAT_BITS-1:0] window);
    logic [31:0] result;
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      result[bit_index] = ^(window & rga_integ_table_pkg::CRC_TREE_NARROW[bit_index]);
    end
    return result;
  endfunction

  // Right-align the piece
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_keep[lane*8+:8] = (CHUNK_COUNT_WIDTH'(lane) < in_count) ? 8'hff : 8'h00;
    end
  end

  assign aligned_s0 = (in_data & lane_keep) << (8 * (CHUNK_COUNT_WIDTH'(LANES) - in_count));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      first_s1   <= in_first;
      last_s1    <= in_last;
      count_s1   <= in_count;
      aligned_s1 <= aligned_s0;
    end
  end

  // Data term
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      first_s2     <= first_s1;
      last_s2      <= last_s1;
      count_s2     <= count_s1;
      data_term_s2 <= narrow_tree(aligned_s1);
    end
  end

  // State update
  assign state_start = first_s2 ? CRC_INIT : state_q;
  assign state_placed = CHUNK_BEAT_BITS'({{(CHUNK_BEAT_BITS - 32) {1'b0}}, state_start} <<
                                         (8 * (CHUNK_COUNT_WIDTH'(LANES) - count_s2)));
  assign state_carried = (count_s2 < CHUNK_COUNT_WIDTH'(4)) ? state_start >> (8 * count_s2) : '0;
  assign state_next = narrow_tree(state_placed) ^ state_carried ^ data_term_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q   <= CRC_INIT;
      out_valid <= 1'b0;
    end else begin
      out_valid <= valid_s2 && last_s2;
      if (valid_s2) begin
        state_q <= state_next;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2 && last_s2) begin
      out_crc <= state_next ^ CRC_FINAL_XOR;
    end
  end

endmodule
