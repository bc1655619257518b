// Memory-side reports: CRC failure and ECC fetch counts, logs, the retry hint for
// withdrawn evictions, and the ready and idle flags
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
    // CRC failures per subchannel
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

  localparam logic [3:0] LOG_KIND_CRC = 4'd1;
  localparam logic [3:0] DEVICE_NONE = 4'd15;

  logic [SUBS-1:0] log_waiting;
  logic [SUBS-1:0] log_room;
  logic [SUBS-1:0] log_grant;
  logic log_ready[SUBS];
  crc_log_t log_head[SUBS];
  crc_log_t log_pick;
  logic [rga_csr_pkg::INCR_WIDTH-1:0] crc_count;
  logic [rga_csr_pkg::INCR_WIDTH-1:0] fetch_count;
  free_count_t free_last_q[SUBS];
  logic [SUBS-1:0] free_gain;
  logic ready_q;
  logic [SUBS-1:0] subs_idle;

  // Failing segments and ECC fetches this cycle
  always_comb begin
    crc_count   = '0;
    fetch_count = '0;
    for (int sub = 0; sub < SUBS; sub++) begin
      crc_count   = crc_count + rga_csr_pkg::INCR_WIDTH'(integ_csr_log_valid[sub]);
      fetch_count = fetch_count + rga_csr_pkg::INCR_WIDTH'(ecc_status_fetch[sub]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_csr_err <= '0;
    end else begin
      mem_csr_err <= '0;
      mem_csr_err.crc <= crc_count;
      mem_csr_err.ecc_fetch <= fetch_count;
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
        .in_valid(integ_csr_log_valid[sub]),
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
          device: DEVICE_NONE,
          sub: log_pick.sub,
          kind: LOG_KIND_CRC,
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
      mem_top_idle <= jobs_top_idle && lines_top_idle && (subs_idle == '1) && !alloc_csr_busy;
    end
  end

endmodule
