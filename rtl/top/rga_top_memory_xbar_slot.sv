// Registered crossbar output of one decoder slot. Beats pass a two-entry
// skid stage, so the ready back to the subchannels comes from a flop and the
// decoder's input comes from one. Verdicts take one register and are checked
// again against the slot's job when they leave it.
module rga_top_memory_xbar_slot
  import rga_pkg::*;
  import rga_top_memory_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    // Crossbar side
    input  logic         xbar_slot_beat_valid,
    output logic         slot_xbar_beat_ready,
    input  dec_beat_t    xbar_slot_beat,
    input  logic         xbar_slot_verdict_valid,
    input  seg_verdict_t xbar_slot_verdict,
    input  ticket_t      xbar_slot_verdict_ticket,
    // Job of the slot
    input  logic         jobs_slot_open,
    input  ticket_t      jobs_slot_ticket,
    // Decoder side
    output logic         slot_dec_beat_valid,
    input  logic         dec_slot_beat_ready,
    output dec_beat_t    slot_dec_beat,
    output logic         slot_dec_verdict_valid,
    output seg_verdict_t slot_dec_verdict
);

  logic verdict_valid_q;
  seg_verdict_t verdict_q;
  ticket_t verdict_ticket_q;

  // Beat stage
  rga_top_skid #(
      .data_t(dec_beat_t)
  ) beat_stage (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(xbar_slot_beat_valid),
      .in_ready(slot_xbar_beat_ready),
      .in_data(xbar_slot_beat),
      .out_valid(slot_dec_beat_valid),
      .out_ready(dec_slot_beat_ready),
      .out_data(slot_dec_beat)
  );

  // Verdict stage. The slot's job can end, and the next one start, while a
  // verdict sits here, so its ticket is compared again on the way out.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_valid_q <= 1'b0;
    end else begin
      verdict_valid_q <= xbar_slot_verdict_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (xbar_slot_verdict_valid) begin
      verdict_q <= xbar_slot_verdict;
      verdict_ticket_q <= xbar_slot_verdict_ticket;
    end
  end

  assign slot_dec_verdict_valid = verdict_valid_q && jobs_slot_open &&
      (verdict_ticket_q == jobs_slot_ticket);
  assign slot_dec_verdict = verdict_q;

endmodule
