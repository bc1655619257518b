// Error-path checks of one subchannel: one ECC fetch per CRC failure, the
// failures waiting for their fetch at each stage, error stripes read only
// for a request, request handshake
module rga_top_memory_ecc_checker
  import rga_pkg::*;
  import rga_chan_pkg::*;
  import rga_integ_pkg::*;
  import rga_top_memory_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input logic          integ_csr_log_valid,
    input logic          integ_ecc_fetch_valid,
    input logic          ecc_integ_fetch_ready,
    input ecc_fetch_t    integ_ecc_fetch,
    input logic          ecc_chan_req_valid,
    input logic          chan_ecc_req_ready,
    input chan_ecc_req_t ecc_chan_req,
    input logic          ecc_chan_req_legacy,
    input logic          chan_ecc_beat_valid,
    input logic          ecc_chan_beat_ready,
    input stripe_beat_t  chan_ecc_beat,
    input chan_ecc_req_t chan_ecc_job,
    input logic          stripe_cmd_valid,
    input logic          stripe_cmd_ready,
    input stripe_cmd_t   stripe_cmd,
    input logic          sub_top_idle
);

  localparam int unsigned COUNT_WIDTH = 8;

  // Where a logged failure waits for its fetch. Integrity holds at most
  // RD_ECC_DEPTH, one more while its log is a cycle behind. The error path
  // then holds a failure of a job it does not correct in its intake
  // register, its ECC-only queue and the request register, and a failure of
  // a corrected job in its intake register or as a segment of the record
  // being collected, of a queued record or of the engine's record, whose
  // fetches are sent one record at a time.
  localparam int unsigned INTEG_LIMIT = RD_ECC_DEPTH + 1;
  localparam int unsigned LEGACY_LIMIT = ECC_LEGACY_DEPTH + 2;
  localparam int unsigned RECORD_LIMIT = (ECC_RECORD_DEPTH + 2) * ECC_SEGMENTS + 1;
  localparam int unsigned PENDING_LIMIT = INTEG_LIMIT + LEGACY_LIMIT + RECORD_LIMIT;

  typedef logic [COUNT_WIDTH-1:0] count_t;

  logic   fetch_fire;
  logic   request_fire;
  logic   beat_fire;
  logic   error_read;
  logic   intake_fire;
  logic   legacy_fetch_fire;
  logic   record_fetch_fire;
  count_t failures_pending_q;
  count_t integ_pending_q;
  count_t legacy_pending_q;
  count_t record_pending_q;
  count_t fetches_open_q;
  count_t beats_q;
  count_t beats_wanted;

  assign request_fire = ecc_chan_req_valid && chan_ecc_req_ready;
  assign fetch_fire = request_fire && ecc_chan_req.fetch_ecc &&
      (ecc_chan_req.kind == JOB_ECC_FETCH);
  assign beat_fire = chan_ecc_beat_valid && ecc_chan_beat_ready;
  assign intake_fire = integ_ecc_fetch_valid && ecc_integ_fetch_ready;
  assign legacy_fetch_fire = fetch_fire && ecc_chan_req_legacy;
  assign record_fetch_fire = fetch_fire && !ecc_chan_req_legacy;
  assign error_read = stripe_cmd_valid && stripe_cmd_ready && (stripe_cmd.op == STRIPE_READ) &&
      (stripe_cmd.tag >= stripe_tag_t'(ERR_TAG_BASE)) &&
      (32'(stripe_cmd.tag) < ERR_TAG_BASE + ERR_SLOTS);

  // Failures logged and not yet fetched, fetches sent and not yet back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      failures_pending_q <= '0;
      integ_pending_q <= '0;
      legacy_pending_q <= '0;
      record_pending_q <= '0;
      fetches_open_q <= '0;
      beats_q <= '0;
    end else begin
      failures_pending_q <= failures_pending_q + count_t'(integ_csr_log_valid) -
          count_t'(fetch_fire);
      integ_pending_q <= integ_pending_q + count_t'(integ_csr_log_valid) - count_t'(intake_fire);
      legacy_pending_q <= legacy_pending_q + count_t'(intake_fire && !integ_ecc_fetch.correct) -
          count_t'(legacy_fetch_fire);
      record_pending_q <= record_pending_q + count_t'(intake_fire && integ_ecc_fetch.correct) -
          count_t'(record_fetch_fire);
      fetches_open_q <= fetches_open_q + count_t'(request_fire) -
          count_t'(beat_fire && chan_ecc_beat.last);
      if (beat_fire) begin
        beats_q <= chan_ecc_beat.last ? '0 : beats_q + 1'b1;
      end
    end
  end

  // Exactly one fetch per failure: never one without a failure waiting, and
  // none left waiting once the subchannel is idle
  fetch_needs_failure_a :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_fire |-> failures_pending_q != '0);

  failures_bounded_a :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(failures_pending_q) <= PENDING_LIMIT);

  // The same by stage. Integrity logs a failure a cycle after queueing it,
  // and the error path takes it no earlier, so no stage count goes below
  // zero. A corrected job's first request of a segment reads its data
  // stripes too, which an ECC-only request never does.
  integ_failures_bounded_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (32'(integ_pending_q) <= INTEG_LIMIT) && (integ_pending_q[COUNT_WIDTH-1] == 1'b0));

  legacy_failures_bounded_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (32'(legacy_pending_q) <= LEGACY_LIMIT) && !(legacy_fetch_fire && (legacy_pending_q == '0)));

  record_failures_bounded_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (32'(record_pending_q) <= RECORD_LIMIT) && !(record_fetch_fire && (record_pending_q == '0)));

  idle_all_fetched_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      sub_top_idle |-> (failures_pending_q == '0) && (integ_pending_q == '0) &&
      (legacy_pending_q == '0) && (record_pending_q == '0) && (fetches_open_q == '0));

  // ECC stripes are read and returned only for a fetch
  error_read_needs_fetch_a :
  assert property (@(posedge clk) disable iff (!rst_n) error_read |-> fetches_open_q != '0);

  beat_needs_fetch_a :
  assert property (@(posedge clk) disable iff (!rst_n) chan_ecc_beat_valid |-> fetches_open_q != '0);

  // A request reads data stripes, ECC stripes or both of a codeword range,
  // the first time as a fetch and the second as a retry of both
  fetch_shape_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ecc_chan_req_valid |-> ((ecc_chan_req.kind == JOB_ECC_FETCH) ||
      ((ecc_chan_req.kind == JOB_RETRY) && ecc_chan_req.fetch_data && ecc_chan_req.fetch_ecc)) &&
      (ecc_chan_req.fetch_ecc || ecc_chan_req.fetch_data) &&
      (ecc_chan_req.codeword_first <= ecc_chan_req.codeword_last));

  // Its beats are the stripes of that range and no more
  assign beats_wanted = (chan_ecc_job.fetch_ecc ? count_t'(stripe_count_t'(
      32'(chan_ecc_job.codeword_last) / CODEWORDS_PER_ECC_STRIPE) - stripe_count_t'(
      32'(chan_ecc_job.codeword_first) / CODEWORDS_PER_ECC_STRIPE) + 1'b1) : '0) +
      (chan_ecc_job.fetch_data ? count_t'(stripe_count_t'(
      (32'(chan_ecc_job.codeword_last) * 4 + 3) / 5) - stripe_count_t'(
      (32'(chan_ecc_job.codeword_first) * 4) / 5) + 1'b1) : '0);

  fetch_beats_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_fire |-> (chan_ecc_beat.last == (beats_q + 1'b1 == beats_wanted)) &&
      (beats_q < beats_wanted));

  // Requests hold until taken
  fetch_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ecc_chan_req_valid && !chan_ecc_req_ready |=> ecc_chan_req_valid && $stable(
      ecc_chan_req
  ));

  integ_fetch_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      integ_ecc_fetch_valid && !ecc_integ_fetch_ready |=> integ_ecc_fetch_valid);

endmodule
