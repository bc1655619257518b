// Memory-side reports: CRC failure, ECC fetch, correction and retry counts, logs,
// the retry hint for withdrawn evictions, and the ready and idle flags
module rga_top_memory_status
  import rga_pkg::*;
  import rga_integ_pkg::*;
  import rga_alloc_pkg::*;
  import rga_top_memory_pkg::*;
#(
    parameter  rga_cfg_t    CFG  = CFG_DEFAULT,
    localparam int unsigned SUBS = CFG.subchannels
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    // CRC failures and error-path events per subchannel
    input  logic                                   integ_csr_log_valid   [SUBS],
    input  crc_log_t                               integ_csr_log         [SUBS],
    // ECC fetches sent to the schedulers
    input  logic                                   ecc_status_fetch      [SUBS],
    // Allocator
    input  logic                                   alloc_csr_busy,
    input  free_count_t                 [SUBS-1:0] alloc_csr_free_stripes,
    // Activity
    input  logic                                   jobs_top_idle,
    input  logic                                   lines_top_idle,
    input  logic                                   sub_top_idle          [SUBS],
    // Deflate format errors
    input  rga_csr_pkg::csr_incr_t                 infl_csr_format_incr,
    // Outputs
    output rga_csr_pkg::csr_err_incr_t             mem_csr_err,
    output rga_csr_pkg::csr_log_event_t            mem_csr_log,
    output logic                                   mem_front_retry,
    output logic                                   mem_top_ready,
    output logic                                   mem_top_idle
);


  localparam int unsigned CORRECTED_WIDTH = 10;
  localparam int unsigned INCR_MAX = (1 << rga_csr_pkg::INCR_WIDTH) - 1;

  logic [SUBS-1:0] log_waiting;
  logic [SUBS-1:0] log_room;
  logic [SUBS-1:0] log_grant;
  logic log_ready[SUBS];
  crc_log_t log_head[SUBS];
  crc_log_t log_pick;
  logic [rga_csr_pkg::INCR_WIDTH-1:0] crc_count;
  logic [rga_csr_pkg::INCR_WIDTH-1:0] fetch_count;
  logic [CORRECTED_WIDTH-1:0] corrected_count;
  logic [CORRECTED_WIDTH-1:0] corrected_left_q;
  logic [CORRECTED_WIDTH-1:0] corrected_total;
  logic [rga_csr_pkg::INCR_WIDTH-1:0] corrected_now;
  logic [rga_csr_pkg::INCR_WIDTH-1:0] uncorrectable_count;
  logic [rga_csr_pkg::INCR_WIDTH-1:0] retry_count;
  logic log_push[SUBS];
  free_count_t free_last_q[SUBS];
  logic [SUBS-1:0] free_gain;
  logic ready_q;
  logic [SUBS-1:0] subs_idle;

  // Failing segments, ECC fetches, corrected codewords, uncorrectable
  // segments and retries this cycle. A retry makes no log entry.
  always_comb begin
    crc_count = '0;
    fetch_count = '0;
    corrected_count = '0;
    uncorrectable_count = '0;
    retry_count = '0;
    for (int sub = 0; sub < SUBS; sub++) begin
      logic [3:0] event_kind;
      event_kind = integ_csr_log[sub].event_kind;
      crc_count = crc_count + rga_csr_pkg::INCR_WIDTH'(integ_csr_log_valid[sub] &&
                                                       (event_kind == ERR_EVENT_CRC));
      fetch_count = fetch_count + rga_csr_pkg::INCR_WIDTH'(ecc_status_fetch[sub]);
      corrected_count = corrected_count + ((integ_csr_log_valid[sub] &&
                                            (event_kind == ERR_EVENT_CORRECTED)) ?
          CORRECTED_WIDTH'(integ_csr_log[sub].codewords) : '0);
      uncorrectable_count = uncorrectable_count + rga_csr_pkg::INCR_WIDTH'(
          integ_csr_log_valid[sub] && (event_kind == ERR_EVENT_UNCORRECTABLE));
      retry_count = retry_count + rga_csr_pkg::INCR_WIDTH'(integ_csr_log_valid[sub] &&
                                                           (event_kind == ERR_EVENT_RETRY));
      log_push[sub] = integ_csr_log_valid[sub] && (event_kind != ERR_EVENT_RETRY);
    end
  end

  // A segment can correct more codewords than one increment carries, so
  // the rest goes out in the following cycles
  assign corrected_total = corrected_left_q + corrected_count;
  assign corrected_now = (corrected_total > CORRECTED_WIDTH'(INCR_MAX)) ?
      rga_csr_pkg::INCR_WIDTH'(INCR_MAX) : rga_csr_pkg::INCR_WIDTH'(corrected_total);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corrected_left_q <= '0;
    end else begin
      corrected_left_q <= corrected_total - CORRECTED_WIDTH'(corrected_now);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_csr_err <= '0;
    end else begin
      mem_csr_err <= '0;
      mem_csr_err.crc <= crc_count;
      mem_csr_err.ecc_fetch <= fetch_count;
      mem_csr_err.corrected <= corrected_now;
      mem_csr_err.uncorrectable <= uncorrectable_count;
      mem_csr_err.retry <= retry_count;
      mem_csr_err.format <= infl_csr_format_incr;
    end
  end

  // Log entries queue per subchannel and leave one a cycle
  for (genvar sub = 0; sub < SUBS; sub++) begin : g_log
    rga_fifo #(
        .DEPTH (LOG_DEPTH),
        .data_t(crc_log_t)
    ) log_fifo (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(log_push[sub]),
        .in_ready(log_room[sub]),
        .in_data(integ_csr_log[sub]),
        .out_valid(log_waiting[sub]),
        .out_ready(log_ready[sub]),
        .out_data(log_head[sub]),
        .fifo_count()
    );
  end

  rga_top_memory_arb #(
      .REQUESTERS(SUBS)
  ) log_arb (
      .clk(clk),
      .rst_n(rst_n),
      .arb_request(log_waiting),
      .arb_advance(1'b1),
      .arb_grant(log_grant)
  );

  always_comb begin
    log_pick = '0;
    for (int sub = 0; sub < SUBS; sub++) begin
      log_ready[sub] = log_grant[sub];
      if (log_grant[sub]) begin
        log_pick = log_pick | log_head[sub];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_csr_log <= '0;
    end else begin
      mem_csr_log <= '{
          valid: (log_waiting != '0),
          segment: log_pick.seg,
          source: log_pick.kind,
          device: log_pick.device,
          sub: log_pick.sub,
          kind: log_pick.event_kind,
          stripe: log_pick.stripe
      };
    end
  end

  // Free stripes went up: a slab left the deferred free or a limit was
  // raised, so withdrawn evictions may try again
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int sub = 0; sub < SUBS; sub++) begin
        free_last_q[sub] <= '0;
      end
      mem_front_retry <= 1'b0;
    end else begin
      for (int sub = 0; sub < SUBS; sub++) begin
        free_last_q[sub] <= alloc_csr_free_stripes[sub];
      end
      mem_front_retry <= (free_gain != '0) && !alloc_csr_busy;
    end
  end

  always_comb begin
    for (int sub = 0; sub < SUBS; sub++) begin
      free_gain[sub] = alloc_csr_free_stripes[sub] > free_last_q[sub];
      subs_idle[sub] = sub_top_idle[sub];
    end
  end

  // Ready once the allocator has come out of its reset-time init
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else if (!alloc_csr_busy) begin
      ready_q <= 1'b1;
    end
  end

  assign mem_top_ready = ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_top_idle <= 1'b0;
    end else begin
      mem_top_idle <= jobs_top_idle && lines_top_idle && (subs_idle == '1) && !alloc_csr_busy &&
          (corrected_left_q == '0);
    end
  end

endmodule
