// Saturating error counters, cleared by any register write
module rga_csr_counters
  import rga_csr_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  csr_err_incr_t                    unit_csr_incr,
    input  logic          [ERR_COUNTERS-1:0] apb_csr_clear,
    output reg_t          [ERR_COUNTERS-1:0] csr_apb_count
);

  csr_incr_t [ERR_COUNTERS-1:0] incr;
  reg_t [ERR_COUNTERS-1:0] count_q;

  // Register order of the increments
  assign incr[ERR_CRC] = unit_csr_incr.crc;
  assign incr[ERR_CORRECTED] = unit_csr_incr.corrected;
  assign incr[ERR_UNCORRECTABLE] = unit_csr_incr.uncorrectable;
  assign incr[ERR_POISONED] = unit_csr_incr.poisoned;
  assign incr[ERR_ECC_FETCH] = unit_csr_incr.ecc_fetch;
  assign incr[ERR_RETRY] = unit_csr_incr.retry;
  assign incr[ERR_INLINE_CORRECTED] = unit_csr_incr.inline_corrected;
  assign incr[ERR_INLINE_UNCORRECTABLE] = unit_csr_incr.inline_uncorrectable;
  assign incr[ERR_FORMAT] = unit_csr_incr.format;

  // An increment in the cycle of a clearing write still counts
  for (genvar i = 0; i < ERR_COUNTERS; i++) begin : g_counter
    logic [REG_WIDTH:0] sum;
    logic update;

    assign sum = {1'b0, count_q[i]} + {{(REG_WIDTH + 1 - INCR_WIDTH) {1'b0}}, incr[i]};
    assign update = apb_csr_clear[i] || (incr[i] != '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[i] <= '0;
      end else if (update) begin
        if (apb_csr_clear[i]) begin
          count_q[i] <= {{(REG_WIDTH - INCR_WIDTH) {1'b0}}, incr[i]};
        end else if (sum[REG_WIDTH]) begin
          count_q[i] <= '1;
        end else begin
          count_q[i] <= sum[REG_WIDTH-1:0];
        end
      end
    end
  end

  assign csr_apb_count = count_q;

endmodule
