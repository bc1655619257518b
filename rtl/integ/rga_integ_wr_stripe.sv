// Write-side stripe assembly. Codewords cut into 80-byte data stripes and
// their check bytes gather five to an ECC stripe. One codeword can release a
// full data stripe, the padded last data stripe and an ECC stripe, which
// leave one per cycle in that order.
module rga_integ_wr_stripe
  import rga_pkg::*;
  import rga_integ_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               rsenc_stripe_valid,
    output logic                               rsenc_stripe_ready,
    input  logic           [CODEWORD_BITS-1:0] rsenc_stripe_message,
    input  logic           [   CHECK_BITS-1:0] rsenc_stripe_check,
    input  codeword_side_t                     rsenc_stripe_side,
    output logic                               stripe_chan_valid,
    input  logic                               stripe_chan_ready,
    output wr_stripe_t                         stripe_chan_write
);

  localparam int unsigned COMBINED_BITS = STRIPE_BITS + CODEWORD_BITS;
  localparam int unsigned FILL_WIDTH = 8;
  localparam int unsigned SLOT_WIDTH = 3;

  // Page state
  sub_t sub_q;
  stripe_addr_t data_addr_q;
  stripe_addr_t ecc_addr_q;
  logic [STRIPE_BITS-1:0] data_acc_q;
  logic [FILL_WIDTH-1:0] data_fill_q;
  logic [STRIPE_BITS-1:0] ecc_acc_q;
  logic [SLOT_WIDTH-1:0] ecc_slot_q;

  // Pending stripes
  logic full_valid_q;
  logic tail_valid_q;
  logic ecc_valid_q;
  logic ecc_last_q;
  logic [STRIPE_BITS-1:0] full_data_q;
  logic [STRIPE_BITS-1:0] tail_data_q;
  logic [STRIPE_BITS-1:0] ecc_data_q;
  stripe_addr_t full_addr_q;
  stripe_addr_t tail_addr_q;
  stripe_addr_t ecc_out_addr_q;

  logic accept;
  logic send;
  sub_t sub_start;
  stripe_addr_t data_addr_start;
  stripe_addr_t ecc_addr_start;
  logic [STRIPE_BITS-1:0] data_acc_start;
  logic [FILL_WIDTH-1:0] data_fill_start;
  logic [STRIPE_BITS-1:0] ecc_acc_start;
  logic [SLOT_WIDTH-1:0] ecc_slot_start;
  logic [COMBINED_BITS-1:0] combined;
  logic full_ready;
  logic [STRIPE_BITS-1:0] remainder;
  logic [FILL_WIDTH-1:0] fill_next;
  logic [STRIPE_BITS-1:0] ecc_merged;
  logic ecc_ready;

  assign rsenc_stripe_ready = !full_valid_q && !tail_valid_q && !ecc_valid_q;
  assign accept = rsenc_stripe_valid && rsenc_stripe_ready;

  // A page starts from empty accumulators
  always_comb begin
    if (rsenc_stripe_side.first) begin
      sub_start = rsenc_stripe_side.sub;
      data_addr_start = rsenc_stripe_side.start_stripe;
      ecc_addr_start  = rsenc_stripe_side.start_stripe +
          STRIPE_ADDR_WIDTH'(rsenc_stripe_side.data_stripes);
      data_acc_start = '0;
      data_fill_start = '0;
      ecc_acc_start = '0;
      ecc_slot_start = '0;
    end else begin
      sub_start       = sub_q;
      data_addr_start = data_addr_q;
      ecc_addr_start  = ecc_addr_q;
      data_acc_start  = data_acc_q;
      data_fill_start = data_fill_q;
      ecc_acc_start   = ecc_acc_q;
      ecc_slot_start  = ecc_slot_q;
    end
  end

  // Data gearbox, fill is always a multiple of 16 bytes
  assign combined = COMBINED_BITS'(data_acc_start) |
      (COMBINED_BITS'(rsenc_stripe_message) << (8 * data_fill_start));
  assign full_ready = (data_fill_start + FILL_WIDTH'(CODEWORD_DATA_BYTES)) >=
      FILL_WIDTH'(STRIPE_BYTES);
  assign remainder = full_ready ? STRIPE_BITS'(combined >> STRIPE_BITS) : combined[STRIPE_BITS-1:0];
  assign fill_next = full_ready ? data_fill_start + FILL_WIDTH'(CODEWORD_DATA_BYTES) -
      FILL_WIDTH'(STRIPE_BYTES) : data_fill_start + FILL_WIDTH'(CODEWORD_DATA_BYTES);

  // Check-byte slots
  assign ecc_merged = ecc_acc_start |
      (STRIPE_BITS'(rsenc_stripe_check) << (CHECK_BITS * ecc_slot_start));
  assign ecc_ready = rsenc_stripe_side.last ||
      (ecc_slot_start == SLOT_WIDTH'(CODEWORDS_PER_ECC_STRIPE - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sub_q        <= '0;
      data_addr_q  <= '0;
      ecc_addr_q   <= '0;
      data_fill_q  <= '0;
      ecc_slot_q   <= '0;
      full_valid_q <= 1'b0;
      tail_valid_q <= 1'b0;
      ecc_valid_q  <= 1'b0;
      ecc_last_q   <= 1'b0;
    end else if (accept) begin
      sub_q <= sub_start;
      full_valid_q <= full_ready;
      tail_valid_q <= rsenc_stripe_side.last && (fill_next != '0);
      ecc_valid_q <= ecc_ready;
      ecc_last_q <= rsenc_stripe_side.last;
      data_addr_q  <= data_addr_start + STRIPE_ADDR_WIDTH'(full_ready) +
          STRIPE_ADDR_WIDTH'(rsenc_stripe_side.last && (fill_next != '0));
      data_fill_q <= rsenc_stripe_side.last ? '0 : fill_next;
      ecc_addr_q <= ecc_addr_start + STRIPE_ADDR_WIDTH'(ecc_ready);
      ecc_slot_q <= ecc_ready ? '0 : ecc_slot_start + 1'b1;
    end else if (send) begin
      if (full_valid_q) begin
        full_valid_q <= 1'b0;
      end else if (tail_valid_q) begin
        tail_valid_q <= 1'b0;
      end else begin
        ecc_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      data_acc_q     <= rsenc_stripe_side.last ? '0 : remainder;
      ecc_acc_q      <= ecc_ready ? '0 : ecc_merged;
      full_data_q    <= combined[STRIPE_BITS-1:0];
      full_addr_q    <= data_addr_start;
      tail_data_q    <= remainder;
      tail_addr_q    <= data_addr_start + STRIPE_ADDR_WIDTH'(full_ready);
      ecc_data_q     <= ecc_merged;
      ecc_out_addr_q <= ecc_addr_start;
    end
  end

  // Output in order: full data stripe, last data stripe, ECC stripe
  assign stripe_chan_valid = full_valid_q || tail_valid_q || ecc_valid_q;
  assign send = stripe_chan_valid && stripe_chan_ready;

  always_comb begin
    stripe_chan_write.sub = sub_q;
    stripe_chan_write.write.kind = JOB_EVICT_WRITE;
    if (full_valid_q) begin
      stripe_chan_write.write.addr = full_addr_q;
      stripe_chan_write.write.data = full_data_q;
      stripe_chan_write.write.last = 1'b0;
    end else if (tail_valid_q) begin
      stripe_chan_write.write.addr = tail_addr_q;
      stripe_chan_write.write.data = tail_data_q;
      stripe_chan_write.write.last = 1'b0;
    end else begin
      stripe_chan_write.write.addr = ecc_out_addr_q;
      stripe_chan_write.write.data = ecc_data_q;
      stripe_chan_write.write.last = ecc_last_q;
    end
  end

endmodule
