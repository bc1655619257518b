// Shared job dispatcher. Host reads get a deadline of their acceptance time
// plus four idle bounds of their mode and wait in the LZ4 or Deflate pool,
// which hands the earliest deadline the next free decoder. Fill chunks
// queue beside them, and raw reads need no decoder and go straight to
// their subchannel. The dispatcher also owns the cycle count that the host
// port stamps requests with.
module rga_chan_dispatch
  import rga_pkg::*;
  import rga_chan_pkg::*;
#(
    parameter rga_cfg_t CFG = CFG_DEFAULT,
    parameter bit LZ4_QUEUED = 1'b0,
    parameter int unsigned PARK_STRIPES = 208,
    parameter int unsigned PARK_JOBS = 4,
    localparam int unsigned SUBS = CFG.subchannels,
    localparam int unsigned LZ4_SLOTS = CFG.lz4_decoders,
    localparam int unsigned DEFLATE_SLOTS = CFG.deflate_decoders * CFG.deflate_lanes
) (
    input  logic                              clk,
    input  logic                              rst_n,
    output deadline_t                         disp_host_time,
    input  latency_t                          csr_disp_latency,
    // Jobs from the map side
    input  logic                              map_disp_valid,
    output logic                              map_disp_ready,
    input  disp_req_t                         map_disp_req,
    // Decoder completions
    input  logic          [    LZ4_SLOTS-1:0] lzd_disp_done,
    input  logic          [DEFLATE_SLOTS-1:0] infl_disp_done,
    // Decoder assignments for the crossbar
    output logic                              disp_xbar_lz4_valid,
    output disp_assign_t                      disp_xbar_lz4,
    output logic                              disp_xbar_deflate_valid,
    output disp_assign_t                      disp_xbar_deflate,
    // Jobs to the subchannels
    output logic          [         SUBS-1:0] disp_chan_job_valid,
    input  logic          [         SUBS-1:0] disp_chan_job_ready,
    output read_job_t     [         SUBS-1:0] disp_chan_job,
    // Park room of a queued read given back by its subchannel
    input  logic          [         SUBS-1:0] chan_disp_park_release,
    input  stripe_count_t [         SUBS-1:0] chan_disp_park_stripes,
    // Stripes of decoder jobs leaving each subchannel scheduler
    input  logic          [         SUBS-1:0] chan_disp_stripe_valid,
    input  disp_stripe_t  [         SUBS-1:0] chan_disp_stripe
);

  // Input stages, one per pool and kind of job and one for raw reads, so a
  // full pool or fill queue never holds back jobs for another
  typedef enum logic [2:0] {
    STAGE_LZ4_READ = 3'd0,
    STAGE_LZ4_FILL = 3'd1,
    STAGE_DEFLATE_READ = 3'd2,
    STAGE_DEFLATE_FILL = 3'd3,
    STAGE_DIRECT = 3'd4
  } disp_stage_e;

  localparam int unsigned STAGES = 5;
  localparam int unsigned SUB_INDEX_WIDTH = (SUBS > 1) ? $clog2(SUBS) : 1;

  deadline_t now_q;
  logic [STAGES-1:0] stage_valid_q;
  disp_entry_t stage_q[STAGES];

  logic stage_load;
  logic [STAGES-1:0] stage_ready;
  logic [STAGES-1:0] stage_open;
  logic hold_valid_q;
  disp_stage_e hold_route_q;
  disp_entry_t hold_q;
  logic hold_load;
  disp_stage_e load_route;
  disp_entry_t load_entry;
  deadline_t idle_bound;
  disp_stage_e route;
  disp_entry_t arrival;
  logic lz4_read_ready;
  logic lz4_fill_ready;
  logic deflate_read_ready;
  logic deflate_fill_ready;
  logic lz4_valid;
  logic lz4_ready;
  disp_entry_t lz4_entry;
  decoder_t lz4_decoder;
  logic lz4_queued;
  logic deflate_valid;
  logic deflate_ready;
  disp_entry_t deflate_entry;
  decoder_t deflate_decoder;
  logic direct_valid;
  logic direct_ready;
  logic [SUBS-1:0] lz4_sub_ready;
  logic [SUBS-1:0] deflate_sub_ready;
  logic [SUBS-1:0] out_in_ready;
  logic [SUBS-1:0] out_push;
  read_job_t out_job[SUBS];
  logic [SUBS-1:0] lz4_stripe_valid;
  logic [SUBS-1:0] deflate_stripe_valid;
  backlog_t backlog_limit_q;

  // Shared cycle count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  assign disp_host_time = now_q;

  // Deadline and stage
  always_comb begin
    case (map_disp_req.mode)
      MODE_LZ4_4K: idle_bound = deadline_t'(IDLE_BOUND_LZ4_4K);
      MODE_DEFL_1K: idle_bound = deadline_t'(IDLE_BOUND_DEFL_1K);
      MODE_DEFL_4K: idle_bound = deadline_t'(IDLE_BOUND_DEFL_4K);
      default: idle_bound = deadline_t'(IDLE_BOUND_LZ4_1K);
    endcase
    case (map_disp_req.mode)
      MODE_LZ4_4K, MODE_LZ4_1K:
      route = (map_disp_req.job.kind == JOB_FILL) ? STAGE_LZ4_FILL : STAGE_LZ4_READ;
      MODE_DEFL_4K, MODE_DEFL_1K:
      route = (map_disp_req.job.kind == JOB_FILL) ? STAGE_DEFLATE_FILL : STAGE_DEFLATE_READ;
      default: route = STAGE_DIRECT;
    endcase
  end

  // A fill keeps its arrival time as its stamp
  assign arrival = '{
          job: map_disp_req.job,
          sub: map_disp_req.sub,
          stamp:
          (
          map_disp_req.job.kind == JOB_FILL
          ) ?
          now_q
          :
          map_disp_req.accept_time
          + (
          (deadline_t'(csr_disp_latency) + idle_bound) << 2
          )
      };

  // A job whose stage is busy waits in the hold register, so the ready to
  // the map side comes from a flop. The stage readies depend on the pools'
  // assignment in the same cycle and settle too late to leave the unit.
  assign map_disp_ready = !hold_valid_q;
  assign stage_open = ~stage_valid_q | stage_ready;
  assign load_route = hold_valid_q ? hold_route_q : route;
  assign load_entry = hold_valid_q ? hold_q : arrival;
  assign stage_load = (hold_valid_q || map_disp_valid) && stage_open[load_route];
  assign hold_load = map_disp_valid && !hold_valid_q && !stage_open[route];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
    end else if (hold_load || stage_load) begin
      hold_valid_q <= hold_load;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_route_q <= STAGE_DIRECT;
      hold_q       <= '0;
    end else if (hold_load) begin
      hold_route_q <= route;
      hold_q       <= arrival;
    end
  end

  assign stage_ready[STAGE_LZ4_READ] = lz4_read_ready;
  assign stage_ready[STAGE_LZ4_FILL] = lz4_fill_ready;
  assign stage_ready[STAGE_DEFLATE_READ] = deflate_read_ready;
  assign stage_ready[STAGE_DEFLATE_FILL] = deflate_fill_ready;
  assign stage_ready[STAGE_DIRECT] = direct_ready;

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    logic load_here;

    assign load_here = stage_load && (load_route == disp_stage_e'(stage));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stage_valid_q[stage] <= 1'b0;
      end else if (load_here || stage_ready[stage]) begin
        stage_valid_q[stage] <= load_here;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stage_q[stage] <= '0;
      end else if (load_here) begin
        stage_q[stage] <= load_entry;
      end
    end
  end

  // Backlog limit: the stripes the port returns in L cycles at 8 in 9,
  // rounded down to 7 in 8, and DISPATCH_BACKLOG_STRIPES more
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      backlog_limit_q <= backlog_t'(DISPATCH_BACKLOG_STRIPES);
    end else begin
      backlog_limit_q <= backlog_t'(DISPATCH_BACKLOG_STRIPES) + backlog_t'(csr_disp_latency) -
          (backlog_t'(csr_disp_latency) >> 3);
    end
  end

  // Each pool counts the stripes of its own jobs
  always_comb begin
    for (int sub = 0; sub < SUBS; sub++) begin
      lz4_stripe_valid[sub] = chan_disp_stripe_valid[sub] && !chan_disp_stripe[sub].deflate;
      deflate_stripe_valid[sub] = chan_disp_stripe_valid[sub] && chan_disp_stripe[sub].deflate;
    end
  end

  // Pools. The memory side turns the LZ4 decoder queue on and parks a
  // queued read's stripes in its subchannel until the decoder opens it.
  rga_chan_dispatch_pool #(
      .DECODERS(LZ4_SLOTS),
      .QUEUED(LZ4_QUEUED),
      .SUBS(SUBS),
      .PARK_STRIPES(PARK_STRIPES),
      .PARK_JOBS(PARK_JOBS)
  ) lz4_pool (
      .clk(clk),
      .rst_n(rst_n),
      .disp_pool_now(now_q),
      .disp_pool_read_valid(stage_valid_q[STAGE_LZ4_READ]),
      .disp_pool_read_ready(lz4_read_ready),
      .disp_pool_read(stage_q[STAGE_LZ4_READ]),
      .disp_pool_fill_valid(stage_valid_q[STAGE_LZ4_FILL]),
      .disp_pool_fill_ready(lz4_fill_ready),
      .disp_pool_fill(stage_q[STAGE_LZ4_FILL]),
      .dec_pool_done(lzd_disp_done),
      .disp_pool_sub_ready(lz4_sub_ready),
      .disp_pool_park_release(chan_disp_park_release),
      .disp_pool_park_stripes(chan_disp_park_stripes),
      .disp_pool_stripe_valid(lz4_stripe_valid),
      .disp_pool_backlog_limit(backlog_limit_q),
      .pool_disp_valid(lz4_valid),
      .pool_disp_ready(lz4_ready),
      .pool_disp_entry(lz4_entry),
      .pool_disp_decoder(lz4_decoder),
      .pool_disp_queued(lz4_queued),
      .pool_busy()
  );

  // Deflate slots take one job at a time, because a slot opens its job
  // when it is assigned
  rga_chan_dispatch_pool #(
      .DECODERS(DEFLATE_SLOTS),
      .QUEUED(1'b0),
      .SUBS(SUBS)
  ) deflate_pool (
      .clk(clk),
      .rst_n(rst_n),
      .disp_pool_now(now_q),
      .disp_pool_read_valid(stage_valid_q[STAGE_DEFLATE_READ]),
      .disp_pool_read_ready(deflate_read_ready),
      .disp_pool_read(stage_q[STAGE_DEFLATE_READ]),
      .disp_pool_fill_valid(stage_valid_q[STAGE_DEFLATE_FILL]),
      .disp_pool_fill_ready(deflate_fill_ready),
      .disp_pool_fill(stage_q[STAGE_DEFLATE_FILL]),
      .dec_pool_done(infl_disp_done),
      .disp_pool_sub_ready(deflate_sub_ready),
      .disp_pool_park_release('0),
      .disp_pool_park_stripes('0),
      .disp_pool_stripe_valid(deflate_stripe_valid),
      .disp_pool_backlog_limit(backlog_limit_q),
      .pool_disp_valid(deflate_valid),
      .pool_disp_ready(deflate_ready),
      .pool_disp_entry(deflate_entry),
      .pool_disp_decoder(deflate_decoder),
      .pool_disp_queued(),
      .pool_busy()
  );

  assign direct_valid = stage_valid_q[STAGE_DIRECT];

  // Subchannel queues; per subchannel the LZ4 pool goes first, then
  // Deflate, then raw reads
  always_comb begin
    for (int sub = 0; sub < SUBS; sub++) begin
      lz4_sub_ready[sub] = out_in_ready[sub];
      deflate_sub_ready[sub] = out_in_ready[sub] &&
          !(lz4_valid && (SUB_INDEX_WIDTH'(lz4_entry.sub) == SUB_INDEX_WIDTH'(sub)));
    end
  end

  assign lz4_ready = out_in_ready[SUB_INDEX_WIDTH'(lz4_entry.sub)];
  assign deflate_ready = out_in_ready[SUB_INDEX_WIDTH'(deflate_entry.sub)] &&
      !(lz4_valid && (lz4_entry.sub == deflate_entry.sub));
  assign direct_ready = out_in_ready[SUB_INDEX_WIDTH'(stage_q[STAGE_DIRECT].sub)] &&
      !(lz4_valid && (lz4_entry.sub == stage_q[STAGE_DIRECT].sub)) &&
      !(deflate_valid && (deflate_entry.sub == stage_q[STAGE_DIRECT].sub));

  always_comb begin
    for (int sub = 0; sub < SUBS; sub++) begin
      out_push[sub] = 1'b0;
      out_job[sub]  = stage_q[STAGE_DIRECT].job;
      if (lz4_valid && (lz4_entry.sub == sub_t'(sub))) begin
        out_push[sub] = out_in_ready[sub];
        out_job[sub] = lz4_entry.job;
        out_job[sub].decoder = lz4_decoder;
        out_job[sub].decoder_deflate = 1'b0;
        out_job[sub].queued = lz4_queued;
        out_job[sub].deadline = lz4_entry.stamp;
      end else if (deflate_valid && (deflate_entry.sub == sub_t'(sub))) begin
        out_push[sub] = out_in_ready[sub];
        out_job[sub] = deflate_entry.job;
        out_job[sub].decoder = deflate_decoder;
        out_job[sub].decoder_deflate = 1'b1;
        out_job[sub].deadline = deflate_entry.stamp;
      end else if (direct_valid && (stage_q[STAGE_DIRECT].sub == sub_t'(sub))) begin
        out_push[sub] = out_in_ready[sub];
        out_job[sub].deadline = stage_q[STAGE_DIRECT].stamp;
      end
    end
  end

  for (genvar sub = 0; sub < SUBS; sub++) begin : g_out
    rga_fifo #(
        .DEPTH (DISPATCH_OUT_DEPTH),
        .data_t(read_job_t)
    ) out_fifo (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(out_push[sub]),
        .in_ready(out_in_ready[sub]),
        .in_data(out_job[sub]),
        .out_valid(disp_chan_job_valid[sub]),
        .out_ready(disp_chan_job_ready[sub]),
        .out_data(disp_chan_job[sub]),
        .fifo_count()
    );
  end

  // Assignments for the crossbar
  assign disp_xbar_lz4_valid = lz4_valid && lz4_ready;
  assign disp_xbar_lz4 = '{
          decoder: lz4_decoder,
          sub: lz4_entry.sub,
          tag: lz4_entry.job.tag,
          kind: lz4_entry.job.kind
      };
  assign disp_xbar_deflate_valid = deflate_valid && deflate_ready;
  assign disp_xbar_deflate = '{
          decoder: deflate_decoder,
          sub: deflate_entry.sub,
          tag: deflate_entry.job.tag,
          kind: deflate_entry.job.kind
      };

endmodule
