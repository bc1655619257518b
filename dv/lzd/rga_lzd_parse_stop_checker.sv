// Parser stop checks, bound to the LZ4 decoder parser
module rga_lzd_parse_stop_checker
  import rga_lzd_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 job_parse_clear,
    input logic                 job_parse_stop,
    input logic                 restart_parse_load,
    input logic     [SLOTS-1:0] parse_queue_push_f,
    input lzd_seq_t [SLOTS-1:0] parse_queue_entry_f,
    input logic                 parse_queue_close_f,
    input logic                 parse_queue_close_error_f
);

  logic error_queued_now;
  logic queue_write;
  logic error_queued_q;

  // Read by the testbench summary, so that a run with no format error is caught
  int unsigned format_errors;

  always_comb begin
    error_queued_now = parse_queue_close_f && parse_queue_close_error_f;
    for (int slot = 0; slot < SLOTS; slot++) begin
      error_queued_now = error_queued_now || (parse_queue_push_f[slot] && parse_queue_entry_f[slot].error);
    end
  end
  assign queue_write = (parse_queue_push_f != '0) || parse_queue_close_f;

  // First format error of the job
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_queued_q <= 1'b0;
    end else if (job_parse_clear || restart_parse_load) begin
      error_queued_q <= 1'b0;
    end else if (error_queued_now) begin
      error_queued_q <= 1'b1;
    end
  end

  // Not reset, because the testbench resets the decoder in mid-run
  initial format_errors = 0;

  always @(posedge clk) begin
    if (rst_n && !job_parse_clear && error_queued_now && !error_queued_q) begin
      format_errors <= format_errors + 1;
    end
  end

  // The parser falls silent at the first format error of a job, until a
  // restart decodes the corrected bytes again. Nothing behind
  // the faulty entry is ever executed, so this is the only place it shows.
  quiet_after_error_a :
  assert property (@(posedge clk) disable iff (!rst_n) error_queued_q |-> !queue_write);

  // Quiet after a stop
  quiet_after_stop_a :
  assert property (@(posedge clk) disable iff (!rst_n) job_parse_stop |-> !queue_write);

endmodule
