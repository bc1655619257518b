// Compression path: one lane per compressor (rga_lzc, rga_enc and write-side
// rga_integ) between the page-buffer eviction streams and the memory side.
// Slab requests, withdraws and commits of all lanes are merged round-robin
// onto single ports, and each lane's stripe writes go to the subchannel its
// slab was granted in. A page commits only after the memory side reports
// its last stripe written.
module rga_top_compress
  import rga_pkg::*;
  import rga_top_compress_pkg::*;
#(
    parameter rga_cfg_t CFG = CFG_DEFAULT,
    localparam int unsigned COMPRESSORS = CFG.compressors,
    localparam int unsigned SUBS = CFG.subchannels
) (
    input logic clk,
    input logic rst_n,
    input rga_csr_pkg::csr_cfg_t csr_cfg,
    output logic comp_top_idle,
    output logic comp_csr_withdrawn,

    // Eviction streams
    input  logic                            front_comp_line_valid[COMPRESSORS],
    output logic                            comp_front_line_ready[COMPRESSORS],
    input  rga_pbuf_pkg::pbuf_stream_line_t front_comp_line      [COMPRESSORS],

    // Commit and withdraw
    output logic          comp_front_commit_valid,
    input  logic          front_comp_commit_ready,
    output evict_commit_t comp_front_commit,
    output logic          comp_front_withdraw_valid,
    input  logic          front_comp_withdraw_ready,
    output evict_job_t    comp_front_withdraw,

    // Slab allocation
    output logic        comp_mem_slab_valid,
    input  logic        mem_comp_slab_ready,
    output slab_req_t   comp_mem_slab,
    input  logic        mem_comp_grant_valid,
    output logic        comp_mem_grant_ready,
    input  slab_grant_t mem_comp_grant,

    // Stripe writes per subchannel
    output logic                           comp_mem_write_valid     [SUBS],
    input  logic                           mem_comp_write_ready     [SUBS],
    output stripe_write_t                  comp_mem_write           [SUBS],
    input  logic                           mem_comp_write_done_valid[SUBS],
    input  rga_chan_pkg::chan_write_done_t mem_comp_write_done      [SUBS]
);

  localparam int unsigned SUB_INDEX_WIDTH = index_width(SUBS);

  // Write completions, registered once before they fan out to every hold
  logic [SUBS-1:0] done_valid_s1;
  rga_chan_pkg::chan_write_done_t [SUBS-1:0] done_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_s1 <= '0;
    end else begin
      for (int sub = 0; sub < SUBS; sub++) begin
        done_valid_s1[sub] <= mem_comp_write_done_valid[sub];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int sub = 0; sub < SUBS; sub++) begin
      if (mem_comp_write_done_valid[sub]) begin
        done_s1[sub] <= mem_comp_write_done[sub];
      end
    end
  end

  // Compressor lanes
  logic [COMPRESSORS-1:0] lane_slab_request_valid;
  logic [COMPRESSORS-1:0] slab_lane_request_ready;
  slab_req_t [COMPRESSORS-1:0] lane_slab_request;
  logic [COMPRESSORS-1:0] slab_lane_grant_valid;
  logic [COMPRESSORS-1:0] lane_slab_grant_ready;
  slab_grant_t slab_lane_grant;
  logic [COMPRESSORS-1:0] lane_top_withdraw_valid;
  logic [COMPRESSORS-1:0] top_lane_withdraw_ready;
  evict_job_t [COMPRESSORS-1:0] lane_top_withdraw;
  logic [COMPRESSORS-1:0] lane_top_write_valid;
  logic [COMPRESSORS-1:0] top_lane_write_ready;
  stripe_write_t [COMPRESSORS-1:0] lane_top_write;
  sub_t [COMPRESSORS-1:0] lane_top_write_sub;
  logic [COMPRESSORS-1:0] lane_top_commit_valid;
  logic [COMPRESSORS-1:0] top_lane_commit_ready;
  evict_commit_t [COMPRESSORS-1:0] lane_top_commit;
  logic [COMPRESSORS-1:0] lane_top_busy;

  for (genvar lane = 0; lane < COMPRESSORS; lane++) begin : g_lane
    rga_top_compress_lane #(
        .SUBS(SUBS)
    ) compress_lane (
        .clk                    (clk),
        .rst_n                  (rst_n),
        .csr_cfg                (csr_cfg),
        .front_lane_line_valid  (front_comp_line_valid[lane]),
        .lane_front_line_ready  (comp_front_line_ready[lane]),
        .front_lane_line        (front_comp_line[lane]),
        .lane_slab_request_valid(lane_slab_request_valid[lane]),
        .slab_lane_request_ready(slab_lane_request_ready[lane]),
        .lane_slab_request      (lane_slab_request[lane]),
        .slab_lane_grant_valid  (slab_lane_grant_valid[lane]),
        .lane_slab_grant_ready  (lane_slab_grant_ready[lane]),
        .slab_lane_grant        (slab_lane_grant),
        .lane_top_withdraw_valid(lane_top_withdraw_valid[lane]),
        .top_lane_withdraw_ready(top_lane_withdraw_ready[lane]),
        .lane_top_withdraw      (lane_top_withdraw[lane]),
        .lane_top_write_valid   (lane_top_write_valid[lane]),
        .top_lane_write_ready   (top_lane_write_ready[lane]),
        .lane_top_write         (lane_top_write[lane]),
        .lane_top_write_sub     (lane_top_write_sub[lane]),
        .mem_lane_done_valid    (done_valid_s1),
        .mem_lane_done          (done_s1),
        .lane_top_commit_valid  (lane_top_commit_valid[lane]),
        .top_lane_commit_ready  (top_lane_commit_ready[lane]),
        .lane_top_commit        (lane_top_commit[lane]),
        .lane_top_busy          (lane_top_busy[lane])
    );
  end

  // Slab requests
  rga_top_compress_slab #(
      .COMPRESSORS(COMPRESSORS)
  ) slab (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .enc_slab_request_valid(lane_slab_request_valid),
      .slab_enc_request_ready(slab_lane_request_ready),
      .enc_slab_request      (lane_slab_request),
      .slab_enc_grant_valid  (slab_lane_grant_valid),
      .enc_slab_grant_ready  (lane_slab_grant_ready),
      .slab_enc_grant        (slab_lane_grant),
      .comp_mem_slab_valid   (comp_mem_slab_valid),
      .mem_comp_slab_ready   (mem_comp_slab_ready),
      .comp_mem_slab         (comp_mem_slab),
      .mem_comp_grant_valid  (mem_comp_grant_valid),
      .comp_mem_grant_ready  (comp_mem_grant_ready),
      .mem_comp_grant        (mem_comp_grant)
  );

  // Withdraws
  rga_top_compress_merge #(
      .INPUTS(COMPRESSORS),
      .data_t(evict_job_t)
  ) withdraw_merge (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (lane_top_withdraw_valid),
      .in_ready (top_lane_withdraw_ready),
      .in_data  (lane_top_withdraw),
      .out_valid(comp_front_withdraw_valid),
      .out_ready(front_comp_withdraw_ready),
      .out_data (comp_front_withdraw)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      comp_csr_withdrawn <= 1'b0;
    end else begin
      comp_csr_withdrawn <= comp_front_withdraw_valid && front_comp_withdraw_ready;
    end
  end

  // Commits
  rga_top_compress_merge #(
      .INPUTS(COMPRESSORS),
      .data_t(evict_commit_t)
  ) commit_merge (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (lane_top_commit_valid),
      .in_ready (top_lane_commit_ready),
      .in_data  (lane_top_commit),
      .out_valid(comp_front_commit_valid),
      .out_ready(front_comp_commit_ready),
      .out_data (comp_front_commit)
  );

  // Stripe writes by granted subchannel
  logic [SUBS-1:0][COMPRESSORS-1:0] write_request;
  logic [SUBS-1:0][COMPRESSORS-1:0] write_grant;

  always_comb begin
    for (int sub = 0; sub < SUBS; sub++) begin
      for (int lane = 0; lane < COMPRESSORS; lane++) begin
        write_request[sub][lane] = lane_top_write_valid[lane] &&
            (SUB_INDEX_WIDTH'(lane_top_write_sub[lane]) == SUB_INDEX_WIDTH'(sub));
      end
    end
  end

  for (genvar sub = 0; sub < SUBS; sub++) begin : g_sub
    logic write_valid;
    stripe_write_t write;

    rga_top_compress_merge #(
        .INPUTS(COMPRESSORS),
        .data_t(stripe_write_t)
    ) write_merge (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (write_request[sub]),
        .in_ready (write_grant[sub]),
        .in_data  (lane_top_write),
        .out_valid(write_valid),
        .out_ready(mem_comp_write_ready[sub]),
        .out_data (write)
    );

    assign comp_mem_write_valid[sub] = write_valid;
    assign comp_mem_write[sub] = write;
  end

  always_comb begin
    for (int lane = 0; lane < COMPRESSORS; lane++) begin
      top_lane_write_ready[lane] = 1'b0;
      for (int sub = 0; sub < SUBS; sub++) begin
        top_lane_write_ready[lane] = top_lane_write_ready[lane] || write_grant[sub][lane];
      end
    end
  end

  // Idle once every lane has committed or withdrawn its pages
  assign comp_top_idle = (lane_top_busy == '0) && !comp_front_commit_valid &&
      !comp_front_withdraw_valid;

endmodule
