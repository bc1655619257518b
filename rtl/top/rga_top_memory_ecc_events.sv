// Error-path events: log entries of corrected, retried and failed segments, and the poison request
module rga_top_memory_ecc_events
  import rga_pkg::*;
  import rga_chan_pkg::*;
  import rga_integ_pkg::*;
  import rga_top_memory_pkg::*;
#(
    localparam int unsigned SEGMENTS = ECC_SEGMENTS
) (
    input  logic                       clk,
    input  logic                       rst_n,
    // Engine's record and the run it corrects
    input  ecc_record_t                engine_events_record,
    input  logic                       engine_events_record_load,
    input  seg_index_t                 engine_events_run_first,
    input  seg_index_t                 engine_events_run_last,
    input  logic                       engine_events_run_retried,
    input  logic        [SEGMENTS-1:0] engine_events_run_failed,
    // Result beats taken from the correction step
    input  logic                       engine_events_fix_fire,
    input  fix_beat_t                  engine_events_fix_beat,
    // Back-pressure on the engine
    output logic                       events_engine_log_busy,
    output logic                       events_fetch_log_ready,
    output logic                       events_engine_poison_wait,
    output logic                       events_engine_poison_hold,
    // Corrections, uncorrectable segments and retries
    output logic                       ecc_sub_log_valid,
    input  logic                       sub_ecc_log_ready,
    output crc_log_t                   ecc_sub_log,
    // Poison request of a job still failing after its retry
    output logic                       ecc_sub_poison_valid,
    input  logic                       sub_ecc_poison_ready,
    output ecc_poison_t                ecc_sub_poison,
    output logic                       events_ecc_idle
);

  ecc_record_t rec_q;
  seg_index_t run_first_q;
  seg_index_t run_last_q;
  logic [SEGMENTS-1:0] run_failed;
  logic fix_fire;
  fix_beat_t fix_ecc_beat;
  logic log_push;
  crc_log_t log_entry;
  logic log_in_ready;
  logic log_busy_q;
  seg_index_t log_index_q;
  seg_index_t log_last_q;
  logic [SEGMENTS-1:0] log_ok_q;
  logic log_final_q;
  logic log_first_ok_q;
  logic [DEVICE_WIDTH-1:0] log_device_q;
  fix_index_t log_codewords_q;
  logic poison_sent_q;
  logic poison_raise;

  assign rec_q = engine_events_record;
  assign run_first_q = engine_events_run_first;
  assign run_last_q = engine_events_run_last;
  assign run_failed = engine_events_run_failed;
  assign fix_fire = engine_events_fix_fire;
  assign fix_ecc_beat = engine_events_fix_beat;

  // Error events of a run, one segment a cycle: a corrected run with its
  // device and codewords on its first corrected segment, a retry, and a
  // segment that failed after its retry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_busy_q      <= 1'b0;
      log_index_q     <= '0;
      log_last_q      <= '0;
      log_ok_q        <= '0;
      log_final_q     <= 1'b0;
      log_first_ok_q  <= 1'b0;
      log_device_q    <= '0;
      log_codewords_q <= '0;
    end else if (fix_fire && fix_ecc_beat.last) begin
      log_busy_q      <= 1'b1;
      log_index_q     <= run_first_q;
      log_last_q      <= run_last_q;
      log_ok_q        <= ~run_failed;
      log_final_q     <= engine_events_run_retried;
      log_first_ok_q  <= 1'b1;
      log_device_q    <= fix_ecc_beat.device;
      log_codewords_q <= fix_ecc_beat.fixed_codewords;
    end else if (log_busy_q && log_in_ready) begin
      log_index_q <= log_index_q + 1'b1;
      if (log_ok_q[log_index_q]) begin
        log_first_ok_q <= 1'b0;
      end
      if (log_index_q == log_last_q) begin
        log_busy_q <= 1'b0;
      end
    end
  end

  assign log_push = log_busy_q && (log_ok_q[log_index_q] ? log_first_ok_q : 1'b1);
  assign log_entry.kind = rec_q.job.kind;
  assign log_entry.sub = '0;
  assign log_entry.stripe = rec_q.slab.start_stripe +
      stripe_addr_t'(rec_q.segs[log_index_q].stripe);
  assign log_entry.seg = rec_q.segs[log_index_q].seg;
  assign log_entry.event_kind = log_ok_q[log_index_q] ? ERR_EVENT_CORRECTED :
      (log_final_q ? ERR_EVENT_UNCORRECTABLE : ERR_EVENT_RETRY);
  assign log_entry.device = log_ok_q[log_index_q] ? log_device_q : ERR_DEVICE_NONE;
  assign log_entry.codewords = log_ok_q[log_index_q] ? 7'(log_codewords_q) : '0;

  rga_fifo #(
      .DEPTH (2),
      .data_t(crc_log_t)
  ) log_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(log_push),
      .in_ready(log_in_ready),
      .in_data(log_entry),
      .out_valid(ecc_sub_log_valid),
      .out_ready(sub_ecc_log_ready),
      .out_data(ecc_sub_log),
      .fifo_count()
  );

  // One poison request per job, raised on the first beat of a retried run
  // that still fails. A request of an earlier job that has not been taken
  // holds the retried run's beats back.
  assign events_engine_poison_wait = ecc_sub_poison_valid && !poison_sent_q && engine_events_run_retried;
  assign poison_raise = fix_fire && (run_failed != '0) && engine_events_run_retried && !poison_sent_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_sub_poison_valid <= 1'b0;
      poison_sent_q <= 1'b0;
    end else begin
      if (poison_raise) begin
        ecc_sub_poison_valid <= 1'b1;
      end else if (sub_ecc_poison_ready) begin
        ecc_sub_poison_valid <= 1'b0;
      end
      if (engine_events_record_load) begin
        poison_sent_q <= 1'b0;
      end else if (poison_raise) begin
        poison_sent_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (poison_raise) begin
      ecc_sub_poison.read <= (rec_q.job.kind == JOB_HOST_READ);
      ecc_sub_poison.tag <= rec_q.job.tag;
      ecc_sub_poison.start_stripe <= rec_q.slab.start_stripe;
    end
  end

  // The resend waits until the request is taken. The job's ticket names it
  // until then, and a host read's error line ends its reader registration,
  // which the hazard table must first have handed to the request.
  assign events_engine_poison_hold = ecc_sub_poison_valid && poison_sent_q;

  assign events_engine_log_busy = log_busy_q;
  assign events_fetch_log_ready = log_in_ready;
  assign events_ecc_idle = !ecc_sub_log_valid && !log_busy_q && !ecc_sub_poison_valid;

endmodule
