// Shared RS(80,64) errors-and-erasures decoder, one codeword per cycle with
// a fixed latency of twelve cycles. Blind mode runs Berlekamp-Massey over the
// syndromes and corrects up to eight symbols. Erasure mode starts from the
// constant erasure locator of the named device and corrects up to 16, and
// both modes share the evaluator, the Chien search and Forney's formula.
module rga_integ_rsdec
  import rga_pkg::*;
  import rga_integ_pkg::*;
#(
    parameter type side_t = logic
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            in_valid,
    input  logic       [  RS_SYMBOLS*8-1:0] in_codeword,
    input  logic       [RS_GROUP_WIDTH-1:0] in_group,
    input  logic                            in_erase,
    input  logic       [  DEVICE_WIDTH-1:0] in_device,
    input  side_t                           in_side,
    output logic                            out_valid,
    output logic       [ CODEWORD_BITS-1:0] out_data,
    output rs_status_e                      out_status,
    output logic       [RS_COUNT_WIDTH-1:0] out_count,
    output logic                            out_device_valid,
    output logic       [  DEVICE_WIDTH-1:0] out_device,
    output side_t                           out_side
);

  localparam int unsigned PATTERN_WIDTH = 6;

  // Syndromes and start state
  gf_t [RS_ROOTS-1:0] syndrome;
  logic [PATTERN_WIDTH-1:0] pattern;
  rs_bm_state_t start_state;
  rs_carry_t start_carry;
  side_t side_pipe[RS_BM_STAGES+4];

  logic valid_s0;
  rs_bm_state_t state_s0;
  rs_carry_t carry_s0;

  logic [RS_BM_STAGES:0] bm_valid;
  rs_bm_state_t bm_state[RS_BM_STAGES+1];
  rs_carry_t bm_carry[RS_BM_STAGES+1];

  // Evaluator
  gf_t [RS_ROOTS-1:0] omega_next;
  logic [RS_COUNT_WIDTH-1:0] degree_next;
  logic valid_s9;
  rs_carry_t carry_s9;
  gf_t [RS_LOCATOR_TERMS-1:0] locator_s9;
  gf_t [RS_ROOTS-1:0] omega_s9;
  logic [RS_COUNT_WIDTH-1:0] degree_s9;
  logic [RS_COUNT_WIDTH-1:0] length_s9;

  // Chien search
  logic [RS_SYMBOLS-1:0] root_next;
  gf_t [CODEWORD_DATA_BYTES-1:0] slope_next;
  gf_t [RS_SYMBOLS-1:0] value_next;
  logic tail_zero_next;
  logic valid_s10;
  logic erase_s10;
  logic clean_s10;
  logic [DEVICE_WIDTH-1:0] device_s10;
  logic [RS_GROUP_WIDTH-1:0] group_s10;
  logic [CODEWORD_BITS-1:0] data_s10;
  logic [RS_SYMBOLS-1:0] root_s10;
  gf_t [CODEWORD_DATA_BYTES-1:0] slope_s10;
  gf_t [RS_SYMBOLS-1:0] value_s10;
  logic tail_zero_s10;
  logic degree_ok_s10;
  logic [RS_COUNT_WIDTH-1:0] degree_s10;

  // Forney and status
  logic [CODEWORD_BITS-1:0] corrected;
  logic [RS_SYMBOLS-1:0] fixed;
  logic [RS_COUNT_WIDTH+1:0] fixed_count;
  logic [RS_COUNT_WIDTH+1:0] root_count;
  logic [DEVICES-1:0] device_hit;
  logic [DEVICE_WIDTH-1:0] device_index;
  logic [DEVICE_WIDTH-1:0] device_hits;
  logic decodable;

  always_comb begin
    for (int bit_index = 0; bit_index < RS_ROOTS * 8; bit_index++) begin
      syndrome[bit_index/8][bit_index%8] =
          ^(in_codeword & rga_integ_table_pkg::RS_SYNDROME_MASK[bit_index]);
    end
  end

  assign pattern = PATTERN_WIDTH'(in_group) * PATTERN_WIDTH'(DEVICES) + PATTERN_WIDTH'(in_device);

  always_comb begin
    start_state = '0;
    if (in_erase) begin
      start_state.locator = rga_integ_table_pkg::RS_ERASURE_LOCATOR[pattern];
      start_state.length  = rga_integ_table_pkg::RS_ERASURE_COUNT[pattern];
    end else begin
      start_state.locator[0]  = 8'h01;
      start_state.previous[0] = 8'h01;
      start_state.gamma       = 8'h01;
      start_state.delta       = syndrome;
      start_state.theta       = syndrome;
    end
    start_carry.erase    = in_erase;
    start_carry.device   = in_device;
    start_carry.group    = in_group;
    start_carry.clean    = (syndrome == '0);
    start_carry.erased   = in_erase ? rga_integ_table_pkg::RS_ERASURE_COUNT[pattern] : '0;
    start_carry.syndrome = syndrome;
    start_carry.codeword = in_codeword;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s0 <= 1'b0;
    end else begin
      valid_s0 <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      state_s0 <= start_state;
      carry_s0 <= start_carry;
    end
  end

  // Sideband delay line
  always_ff @(posedge clk) begin
    side_pipe[0] <= in_side;
    for (int stage = 1; stage < RS_BM_STAGES + 4; stage++) begin
      side_pipe[stage] <= side_pipe[stage-1];
    end
  end

  // Berlekamp-Massey, two steps per stage
  assign bm_valid[0] = valid_s0;
  assign bm_state[0] = state_s0;
  assign bm_carry[0] = carry_s0;

  for (genvar stage = 0; stage < RS_BM_STAGES; stage++) begin : g_bm
    rga_integ_rsdec_bm #(
        .FIRST_STEP(2 * stage),
        .STEPS(2)
    ) bm (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(bm_valid[stage]),
        .in_state(bm_state[stage]),
        .in_carry(bm_carry[stage]),
        .out_valid(bm_valid[stage+1]),
        .out_state(bm_state[stage+1]),
        .out_carry(bm_carry[stage+1])
    );
  end

  // Error evaluator and locator degree
  for (genvar power = 0; power < RS_ROOTS; power++) begin : g_omega
    always_comb begin
      omega_next[power] = '0;
      for (int index = 0; index <= power; index++) begin
        omega_next[power] ^= gf_mul(bm_state[RS_BM_STAGES].locator[index],
                                    bm_carry[RS_BM_STAGES].syndrome[power-index]);
      end
    end
  end

  always_comb begin
    degree_next = '0;
    for (int index = 1; index < RS_LOCATOR_TERMS; index++) begin
      if (bm_state[RS_BM_STAGES].locator[index] != '0) begin
        degree_next = RS_COUNT_WIDTH'(index);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s9 <= 1'b0;
    end else begin
      valid_s9 <= bm_valid[RS_BM_STAGES];
    end
  end

  always_ff @(posedge clk) begin
    if (bm_valid[RS_BM_STAGES]) begin
      carry_s9   <= bm_carry[RS_BM_STAGES];
      locator_s9 <= bm_state[RS_BM_STAGES].locator;
      length_s9  <= bm_state[RS_BM_STAGES].length;
      omega_s9   <= omega_next;
      degree_s9  <= degree_next;
    end
  end

  // Chien search over every symbol. Evaluating a polynomial at a fixed
  // point is linear in its coefficient bits, so each result bit is one
  // generated mask over the registered coefficients.
  for (genvar position = 0; position < RS_SYMBOLS; position++) begin : g_chien
    gf_t locator_sum;

    for (genvar bit_index = 0; bit_index < 8; bit_index++) begin : g_bit
      assign locator_sum[bit_index] = ^(locator_s9 &
          rga_integ_table_pkg::RS_CHIEN_LOCATOR[position*8+bit_index]);
      assign value_next[position][bit_index] = ^(omega_s9 &
          rga_integ_table_pkg::RS_CHIEN_VALUE[position*8+bit_index]);
    end

    assign root_next[position] = (locator_sum == '0);
  end

  for (genvar position = 0; position < CODEWORD_DATA_BYTES; position++) begin : g_slope
    for (genvar bit_index = 0; bit_index < 8; bit_index++) begin : g_bit
      assign slope_next[position][bit_index] = ^(locator_s9 &
          rga_integ_table_pkg::RS_CHIEN_SLOPE[position*8+bit_index]);
    end
  end

  // Erasure mode must explain every syndrome with the erased symbols alone
  always_comb begin
    tail_zero_next = 1'b1;
    for (int power = 0; power < RS_ROOTS; power++) begin
      if (RS_COUNT_WIDTH'(power) >= carry_s9.erased && omega_s9[power] != '0) begin
        tail_zero_next = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s10 <= 1'b0;
    end else begin
      valid_s10 <= valid_s9;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s9) begin
      erase_s10 <= carry_s9.erase;
      clean_s10 <= carry_s9.clean;
      device_s10 <= carry_s9.device;
      group_s10 <= carry_s9.group;
      data_s10 <= carry_s9.codeword[CODEWORD_BITS-1:0];
      root_s10 <= root_next;
      slope_s10 <= slope_next;
      value_s10 <= value_next;
      tail_zero_s10 <= tail_zero_next;
      degree_s10 <= degree_s9;
      degree_ok_s10 <= carry_s9.erase ? (degree_s9 == carry_s9.erased) :
          ((degree_s9 == length_s9) && (length_s9 <= RS_COUNT_WIDTH'(RS_BLIND_LIMIT)));
    end
  end

  // Forney correction of the data bytes
  for (genvar position = 0; position < CODEWORD_DATA_BYTES; position++) begin : g_forney
    rga_integ_rsdec_forney forney (
        .root(root_s10[position]),
        .value(value_s10[position]),
        .slope(slope_s10[position]),
        .locator_power(rga_integ_table_pkg::RS_LOCATOR[position]),
        .data(data_s10[position*8+:8]),
        .corrected(corrected[position*8+:8])
    );
  end

  always_comb begin
    fixed = root_s10;
    for (int position = 0; position < RS_SYMBOLS; position++) begin
      if (value_s10[position] == '0) begin
        fixed[position] = 1'b0;
      end
    end
    fixed_count = '0;
    root_count  = '0;
    device_hit  = '0;
    for (int position = 0; position < RS_SYMBOLS; position++) begin
      fixed_count += (RS_COUNT_WIDTH + 2)'(fixed[position]);
      root_count += (RS_COUNT_WIDTH + 2)'(root_s10[position]);
      if (fixed[position]) begin
        device_hit[rga_integ_table_pkg::RS_DEVICE[group_s10][position*4+:4]] = 1'b1;
      end
    end
    device_index = '0;
    device_hits  = '0;
    for (int device = 0; device < DEVICES; device++) begin
      device_hits += DEVICE_WIDTH'(device_hit[device]);
      if (device_hit[device]) begin
        device_index = DEVICE_WIDTH'(device);
      end
    end
    decodable = degree_ok_s10 && (root_count == (RS_COUNT_WIDTH + 2)'(degree_s10)) &&
        (!erase_s10 || tail_zero_s10);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= valid_s10;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s10) begin
      out_data <= (decodable || clean_s10) ? corrected : data_s10;
      out_count <= decodable ? RS_COUNT_WIDTH'(fixed_count) : '0;
      out_device <= erase_s10 ? device_s10 : device_index;
      out_device_valid <= decodable && !clean_s10 &&
          (erase_s10 ? (fixed_count != '0) : (device_hits == DEVICE_WIDTH'(1)));
      if (clean_s10) begin
        out_status <= RS_CLEAN;
      end else if (decodable) begin
        out_status <= RS_CORRECTED;
      end else begin
        out_status <= RS_UNCORRECTABLE;
      end
    end
  end

  assign out_side = side_pipe[RS_BM_STAGES+3];

endmodule
