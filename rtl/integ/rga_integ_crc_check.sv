// Read-side CRC-32C check of one lane range of an 80-byte stripe per cycle.
// We never shift the stripe: lanes outside the range are zeroed, the state
// moves by a fixed 80-byte advance, the initial value enters as a constant
// picked by the start lane, and the residue of a segment followed by its own
// CRC is compared with a constant picked by the end lane.
module rga_integ_crc_check
  import rga_pkg::*;
  import rga_integ_pkg::*;
#(
    parameter type meta_t = logic,
    parameter int unsigned BLOCK_BYTES = STRIPE_BYTES
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 in_valid,
    input  stripe_data_t                         in_data,
    input  logic         [STRIPE_LANE_WIDTH-1:0] in_lo,
    input  logic         [STRIPE_LANE_WIDTH-1:0] in_hi,
    input  logic                                 in_first,
    input  logic                                 in_last,
    input  meta_t                                in_meta,
    output logic                                 out_valid,
    output logic                                 out_pass,
    output meta_t                                out_meta
);

  localparam int unsigned PARTS = 5;
  localparam int unsigned PART_BITS = STRIPE_BITS / PARTS;
  localparam int unsigned BLOCK_LANE = STRIPE_BYTES - BLOCK_BYTES;

  logic valid_s1;
  logic first_s1;
  logic last_s1;
  logic [STRIPE_LANE_WIDTH-1:0] lo_s1;
  logic [STRIPE_LANE_WIDTH-1:0] hi_s1;
  stripe_data_t data_s1;
  meta_t meta_s1;
  stripe_data_t masked_s1;

  logic valid_s2;
  logic first_s2;
  logic last_s2;
  meta_t meta_s2;
  logic [PARTS-1:0][31:0] partial_s2;
  logic [PARTS-1:0][31:0] partial_next;
  logic [31:0] init_term_s2;
  logic [31:0] residue_s2;

  logic [31:0][31:0] advance;
  logic [31:0] state_q;
  logic [31:0] state_advanced;
  logic [31:0] state_next;

  // Piece register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      first_s1 <= in_first;
      last_s1  <= in_last;
      lo_s1    <= in_lo;
      hi_s1    <= in_hi;
      data_s1  <= in_data;
      meta_s1  <= in_meta;
    end
  end

  // Lane mask and partial trees
  always_comb begin
    for (int lane = 0; lane < STRIPE_BYTES; lane++) begin
      masked_s1[lane*8+:8] = ((STRIPE_LANE_WIDTH'(lane) >= lo_s1) &&
                              (STRIPE_LANE_WIDTH'(lane) < hi_s1)) ? data_s1[lane*8+:8] : 8'h00;
    end
    for (int part = 0; part < PARTS; part++) begin
      for (int bit_index = 0; bit_index < 32; bit_index++) begin
        partial_next[part][bit_index] = ^(masked_s1[part*PART_BITS+:PART_BITS] &
            rga_integ_table_pkg::CRC_TREE_STRIPE[bit_index][part*PART_BITS+:PART_BITS]);
      end
    end
  end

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
      meta_s2      <= meta_s1;
      partial_s2   <= partial_next;
      init_term_s2 <= rga_integ_table_pkg::CRC_INIT_AT_LANE[lo_s1];
      residue_s2   <= rga_integ_table_pkg::CRC_RESIDUE_AT_LANE[hi_s1];
    end
  end

  // State loop. A shorter block sits in the top lanes of the stripe, and
  // for a reflected CRC its advance equals the tree over its first four lanes.
  always_comb begin
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      advance[bit_index] = (BLOCK_BYTES == STRIPE_BYTES) ?
          rga_integ_table_pkg::CRC_ADVANCE_STRIPE[bit_index] :
          rga_integ_table_pkg::CRC_TREE_STRIPE[bit_index][BLOCK_LANE*8+:32];
      state_advanced[bit_index] = ^(state_q & advance[bit_index]);
    end
  end

  assign state_next = (first_s2 ? init_term_s2 : state_advanced) ^ partial_s2[0] ^ partial_s2[1] ^
      partial_s2[2] ^ partial_s2[3] ^ partial_s2[4];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q   <= '0;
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
      out_pass <= (state_next == residue_s2);
      out_meta <= meta_s2;
    end
  end

endmodule
