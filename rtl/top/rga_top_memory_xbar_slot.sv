// Registered crossbar output of one decoder slot. Beats pass a RAM queue
// that holds a whole chunk, so the ready back to the subchannels comes from a
// flop, the decoder's input comes from one, and a push into the empty queue
// reaches the decoder in the next cycle. The integrity unit releases a
// verdict once its segment's last beat has left for the decoder, and here
// that beat can still wait, so each verdict is queued with the count of
// beats taken before it and reaches the decoder only after those beats have.
module rga_top_memory_xbar_slot
  import rga_pkg::*;
  import rga_top_memory_pkg::*;
#(
    parameter  int unsigned BEAT_DEPTH       = 80,
    parameter  int unsigned VERDICT_DEPTH    = 8,
    localparam int unsigned BEATS_HELD       = BEAT_DEPTH,
    localparam int unsigned BEAT_COUNT_WIDTH = $clog2(BEATS_HELD + 1) + 2
) (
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

  typedef logic [BEAT_COUNT_WIDTH-1:0] beat_count_t;

  typedef struct packed {
    seg_verdict_t verdict;
    ticket_t      ticket;
    beat_count_t  beats_before;
  } slot_verdict_t;

  logic beat_in_fire;
  logic beat_out_fire;
  beat_count_t beats_in_q;
  beat_count_t beats_out_q;
  beat_count_t beats_ahead;

  slot_verdict_t verdict_in;
  slot_verdict_t verdict_head;
  logic verdict_in_ready;
  logic verdict_head_valid;
  logic verdict_pop;
  logic verdict_due;
  logic verdict_current;

  // Beat queue
  rga_fifo_ram #(
      .DEPTH (BEAT_DEPTH),
      .data_t(dec_beat_t)
  ) beat_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(xbar_slot_beat_valid),
      .in_ready(slot_xbar_beat_ready),
      .in_data(xbar_slot_beat),
      .out_valid(slot_dec_beat_valid),
      .out_ready(dec_slot_beat_ready),
      .out_data(slot_dec_beat),
      .fifo_count()
  );

  // Beat counts on both sides
  assign beat_in_fire  = xbar_slot_beat_valid && slot_xbar_beat_ready;
  assign beat_out_fire = slot_dec_beat_valid && dec_slot_beat_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_in_q  <= '0;
      beats_out_q <= '0;
    end else begin
      if (beat_in_fire) begin
        beats_in_q <= beats_in_q + 1'b1;
      end
      if (beat_out_fire) begin
        beats_out_q <= beats_out_q + 1'b1;
      end
    end
  end

  // Verdict queue
  assign verdict_in.verdict = xbar_slot_verdict;
  assign verdict_in.ticket = xbar_slot_verdict_ticket;
  assign verdict_in.beats_before = beats_in_q;

  rga_fifo #(
      .DEPTH (VERDICT_DEPTH),
      .data_t(slot_verdict_t)
  ) verdict_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(xbar_slot_verdict_valid),
      .in_ready(verdict_in_ready),
      .in_data(verdict_in),
      .out_valid(verdict_head_valid),
      .out_ready(verdict_pop),
      .out_data(verdict_head),
      .fifo_count()
  );

  // A head whose beats are all out is due. The count can run one or two
  // beats past the head while an earlier verdict of the same beat leaves,
  // which shows as a negative distance.
  assign beats_ahead = verdict_head.beats_before - beats_out_q;
  assign verdict_due = (beats_ahead == '0) || beats_ahead[BEAT_COUNT_WIDTH-1];

  // A verdict of a job that has since closed is dropped
  assign verdict_current = jobs_slot_open && (verdict_head.ticket == jobs_slot_ticket);
  assign verdict_pop = verdict_head_valid && (verdict_due || !verdict_current);

  assign slot_dec_verdict_valid = verdict_head_valid && verdict_due && verdict_current;
  assign slot_dec_verdict = verdict_head.verdict;

endmodule
