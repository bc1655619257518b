// RS(80,64) systematic encoder over GF(2^8), one 64-byte message per cycle.
// Every check bit is a fixed XOR of message bits, so the encoder is the
// generated GF(2) matrix split into four partial sums and a final sum, with
// a register in front. The sideband travels with the message.
module rga_integ_rsenc
  import rga_integ_pkg::*;
#(
    parameter type side_t = logic
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      in_valid,
    output logic                      in_ready,
    input  logic  [CODEWORD_BITS-1:0] in_message,
    input  side_t                     in_side,
    output logic                      out_valid,
    input  logic                      out_ready,
    output logic  [CODEWORD_BITS-1:0] out_message,
    output logic  [   CHECK_BITS-1:0] out_check,
    output side_t                     out_side
);

  localparam int unsigned PARTS = 4;
  localparam int unsigned PART_BITS = CODEWORD_BITS / PARTS;

  logic valid_s0;
  logic ready_s0;
  logic [CODEWORD_BITS-1:0] message_s0;
  side_t side_s0;

  logic valid_s1;
  logic ready_s1;
  logic [CODEWORD_BITS-1:0] message_s1;
  side_t side_s1;
  logic [PARTS-1:0][CHECK_BITS-1:0] partial_s1;
  logic [PARTS-1:0][CHECK_BITS-1:0] partial_next;

  logic valid_s2;
  logic ready_s2;
  logic [CODEWORD_BITS-1:0] message_s2;
  side_t side_s2;
  logic [CHECK_BITS-1:0] check_s2;

  assign ready_s2 = !valid_s2 || out_ready;
  assign ready_s1 = !valid_s1 || ready_s2;
  assign ready_s0 = !valid_s0 || ready_s1;
  assign in_ready = ready_s0;

  // Input register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s0 <= 1'b0;
    end else if (ready_s0) begin
      valid_s0 <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (ready_s0 && in_valid) begin
      message_s0 <= in_message;
      side_s0    <= in_side;
    end
  end

  // Partial sums
  always_comb begin
    for (int part = 0; part < PARTS; part++) begin
      for (int bit_index = 0; bit_index < CHECK_BITS; bit_index++) begin
        partial_next[part][bit_index] = ^(message_s0[part*PART_BITS+:PART_BITS] &
            rga_integ_table_pkg::RS_CHECK_MASK[bit_index][part*PART_BITS+:PART_BITS]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else if (ready_s1) begin
      valid_s1 <= valid_s0;
    end
  end

  always_ff @(posedge clk) begin
    if (ready_s1 && valid_s0) begin
      message_s1 <= message_s0;
      side_s1    <= side_s0;
      partial_s1 <= partial_next;
    end
  end

  // Final sum
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else if (ready_s2) begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (ready_s2 && valid_s1) begin
      message_s2 <= message_s1;
      side_s2    <= side_s1;
      check_s2   <= partial_s1[0] ^ partial_s1[1] ^ partial_s1[2] ^ partial_s1[3];
    end
  end

  assign out_valid   = valid_s2;
  assign out_message = message_s2;
  assign out_check   = check_s2;
  assign out_side    = side_s2;

endmodule
