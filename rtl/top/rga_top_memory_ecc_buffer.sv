// Error-path buffer of one subchannel. Data stripes fetched for a failing
// job are cut into 64-byte codeword words as they arrive, kept in two banks
// by word parity, and ECC stripes are kept whole. The correction step reads
// a codeword a cycle (word and check bytes), writes corrected words back,
// and the resend reads two neighbouring words a cycle to rebuild a stripe.
module rga_top_memory_ecc_buffer
  import rga_pkg::*;
  import rga_integ_pkg::*;
#(
    localparam int unsigned WORD_WIDTH = 7,
    localparam int unsigned ECC_INDEX_WIDTH = 4,
    localparam int unsigned STRIPE_INDEX_WIDTH = 7
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    // Stripes from the scheduler: a data stripe at slab stripe in_stripe,
    // kept only for the words in_word_first to in_word_last
    input  logic                                  in_valid,
    input  logic                                  in_ecc,
    input  logic                                  in_request_first,
    input  logic         [STRIPE_INDEX_WIDTH-1:0] in_stripe,
    input  logic         [   ECC_INDEX_WIDTH-1:0] in_ecc_index,
    input  logic         [        WORD_WIDTH-1:0] in_word_first,
    input  logic         [        WORD_WIDTH-1:0] in_word_last,
    input  stripe_data_t                          in_data,
    // Corrected words
    input  logic                                  fix_write,
    input  logic         [        WORD_WIDTH-1:0] fix_word,
    input  logic         [     CODEWORD_BITS-1:0] fix_data,
    // Codeword reads for the correction step
    input  logic                                  gather_read,
    input  logic         [        WORD_WIDTH-1:0] gather_word,
    input  logic         [   ECC_INDEX_WIDTH-1:0] gather_ecc_index,
    input  logic         [                   2:0] gather_ecc_slot,
    output logic         [      RS_SYMBOLS*8-1:0] gather_codeword,
    // Stripe reads for the resend
    input  logic                                  resend_read,
    input  logic         [STRIPE_INDEX_WIDTH-1:0] resend_stripe,
    output stripe_data_t                          resend_data
);

  localparam int unsigned BANK_DEPTH = 1 << (WORD_WIDTH - 1);
  localparam int unsigned ECC_DEPTH = 1 << ECC_INDEX_WIDTH;
  localparam int unsigned WORD_BYTES = CODEWORD_DATA_BYTES;

  // Repacking
  logic [1:0] in_quarter;
  logic [WORD_WIDTH-1:0] in_word;
  logic [WORD_WIDTH-1:0] in_next_word;
  logic [CODEWORD_BITS-1:0] carry_q;
  logic carry_valid_q;
  logic [CODEWORD_BITS-1:0] in_word_data;
  logic [CODEWORD_BITS-1:0] in_next_data;
  logic in_word_write;
  logic in_next_write;

  // Banks
  logic [1:0] bank_write;
  logic [1:0][WORD_WIDTH-2:0] bank_write_addr;
  logic [1:0][CODEWORD_BITS-1:0] bank_wdata;
  logic [1:0] bank_read;
  logic [1:0][WORD_WIDTH-2:0] bank_read_addr;
  logic [1:0][CODEWORD_BITS-1:0] bank_rdata;
  logic [ECC_INDEX_WIDTH-1:0] ecc_read_index;
  stripe_data_t ecc_rdata;

  // Reads in flight
  logic gather_parity_q;
  logic [2:0] gather_slot_q;
  logic [1:0] resend_quarter_q;
  logic resend_parity_q;
  logic [WORD_WIDTH-1:0] resend_word;
  logic [WORD_WIDTH-1:0] resend_next_word;

  // Stripe t holds expanded bytes 80t to 80t + 79: the tail of word
  // t + t/4 from lane 16 (t mod 4) and the head of the next word
  assign in_quarter = in_stripe[1:0];
  assign in_word = WORD_WIDTH'(in_stripe) + WORD_WIDTH'(in_stripe[STRIPE_INDEX_WIDTH-1:2]);
  assign in_next_word = in_word + 1'b1;

  always_comb begin
    logic [CODEWORD_BITS-1:0] carry_keep;
    for (int lane = 0; lane < WORD_BYTES; lane++) begin
      carry_keep[lane*8+:8] = (lane < 16 * int'(in_quarter)) ? 8'hff : 8'h00;
    end
    in_word_data = CODEWORD_BITS'(in_data << (128 * int'(in_quarter))) | (carry_q & carry_keep);
    in_next_data = CODEWORD_BITS'(in_data >> 128);
  end

  assign in_word_write = in_valid && !in_ecc && (in_word >= in_word_first) &&
      (in_word <= in_word_last) &&
      ((in_quarter == '0) || (carry_valid_q && !in_request_first));
  assign in_next_write = in_valid && !in_ecc && (in_quarter == 2'd3) &&
      (in_next_word >= in_word_first) && (in_next_word <= in_word_last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry_valid_q <= 1'b0;
    end else if (in_valid && !in_ecc) begin
      carry_valid_q <= (in_quarter != 2'd3);
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && !in_ecc) begin
      carry_q <= CODEWORD_BITS'(in_data >> (8 * (WORD_BYTES - 16 * int'(in_quarter))));
    end
  end

  // Bank writes: a corrected word, or up to two repacked words of different parity
  always_comb begin
    bank_write = '0;
    bank_write_addr = '0;
    bank_wdata = '0;
    if (fix_write) begin
      bank_write[fix_word[0]] = 1'b1;
      bank_write_addr[fix_word[0]] = fix_word[WORD_WIDTH-1:1];
      bank_wdata[fix_word[0]] = fix_data;
    end else begin
      if (in_word_write) begin
        bank_write[in_word[0]] = 1'b1;
        bank_write_addr[in_word[0]] = in_word[WORD_WIDTH-1:1];
        bank_wdata[in_word[0]] = in_word_data;
      end
      if (in_next_write) begin
        bank_write[in_next_word[0]] = 1'b1;
        bank_write_addr[in_next_word[0]] = in_next_word[WORD_WIDTH-1:1];
        bank_wdata[in_next_word[0]] = in_next_data;
      end
    end
  end

  // Bank reads: one word for a codeword, two neighbours for a stripe
  assign resend_word = WORD_WIDTH'(resend_stripe) +
      WORD_WIDTH'(resend_stripe[STRIPE_INDEX_WIDTH-1:2]);
  assign resend_next_word = resend_word + 1'b1;

  always_comb begin
    bank_read = '0;
    bank_read_addr = '0;
    if (gather_read) begin
      bank_read[gather_word[0]] = 1'b1;
      bank_read_addr[gather_word[0]] = gather_word[WORD_WIDTH-1:1];
    end else if (resend_read) begin
      bank_read = '1;
      bank_read_addr[resend_word[0]] = resend_word[WORD_WIDTH-1:1];
      bank_read_addr[resend_next_word[0]] = resend_next_word[WORD_WIDTH-1:1];
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    rga_ram_1r1w #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(CODEWORD_BITS)
    ) words (
        .clk(clk),
        .ram_read(bank_read[bank]),
        .ram_read_addr(bank_read_addr[bank]),
        .ram_rdata(bank_rdata[bank]),
        .ram_write(bank_write[bank]),
        .ram_write_addr(bank_write_addr[bank]),
        .ram_wdata(bank_wdata[bank])
    );
  end

  assign ecc_read_index = gather_ecc_index;

  rga_ram_1r1w #(
      .DEPTH(ECC_DEPTH),
      .WIDTH(STRIPE_BITS)
  ) checks (
      .clk(clk),
      .ram_read(gather_read),
      .ram_read_addr(ecc_read_index),
      .ram_rdata(ecc_rdata),
      .ram_write(in_valid && in_ecc),
      .ram_write_addr(in_ecc_index),
      .ram_wdata(in_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gather_parity_q  <= 1'b0;
      gather_slot_q    <= '0;
      resend_quarter_q <= '0;
      resend_parity_q  <= 1'b0;
    end else begin
      if (gather_read) begin
        gather_parity_q <= gather_word[0];
        gather_slot_q   <= gather_ecc_slot;
      end
      if (resend_read) begin
        resend_quarter_q <= resend_stripe[1:0];
        resend_parity_q  <= resend_word[0];
      end
    end
  end

  // Codeword: 64 data bytes, then its 16 check bytes from the ECC stripe
  assign gather_codeword = {
    CHECK_BITS'(ecc_rdata >> (CHECK_BITS * int'(gather_slot_q))), bank_rdata[gather_parity_q]
  };

  // Stripe: the two words from lane 16 (t mod 4) of the first one on
  always_comb begin
    logic [2*CODEWORD_BITS-1:0] pair;
    pair = {bank_rdata[!resend_parity_q], bank_rdata[resend_parity_q]};
    resend_data = STRIPE_BITS'(pair >> (128 * int'(resend_quarter_q)));
  end

endmodule
