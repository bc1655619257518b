// Error log of the four newest events, newest in entry 0
module rga_csr_log
  import rga_csr_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  csr_log_event_t                   unit_csr_log,
    input  logic                             apb_log_clear,
    output csr_log_event_t [LOG_ENTRIES-1:0] log_apb_entry
);

  csr_log_event_t [LOG_ENTRIES-1:0] entry_q;
  logic update;

  assign update = unit_csr_log.valid || apb_log_clear;

  // A clear drops the old entries, and an event of the same cycle is kept
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q <= '0;
    end else if (update) begin
      for (int k = LOG_ENTRIES - 1; k > 0; k--) begin
        entry_q[k] <= apb_log_clear ? '0 : entry_q[k-1];
      end
      entry_q[0] <= unit_csr_log.valid ? unit_csr_log : '0;
    end
  end

  assign log_apb_entry = entry_q;

endmodule
