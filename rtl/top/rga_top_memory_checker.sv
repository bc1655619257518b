// Memory-side cluster checks: boundary handshakes and crossbar
module rga_top_memory_checker
  import rga_pkg::*;
  import rga_chan_pkg::*;
  import rga_top_memory_pkg::*;
#(
    parameter  rga_cfg_t    CFG       = CFG_DEFAULT,
    localparam int unsigned SUBS      = CFG.subchannels,
    localparam int unsigned LZ4_SLOTS = CFG.lz4_decoders,
    localparam int unsigned SOURCES   = LZ4_SLOTS + SUBS + 1
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        mem_front_fill_valid,
    input logic                                        front_mem_fill_ready,
    input rga_lzd_pkg::lzd_fill_line_t                 mem_front_fill,
    input logic                                        mem_comp_grant_valid,
    input logic                                        comp_mem_grant_ready,
    input slab_grant_t                                 mem_comp_grant,
    input logic                                        mem_front_poison_valid,
    input logic                                        front_mem_poison_ready,
    input rga_top_pkg::top_poison_t                    mem_front_poison,
    input logic                                        mem_front_meta_rsp_valid[     SUBS],
    input logic                                        front_mem_meta_rsp_ready[     SUBS],
    input chan_meta_rsp_t                              mem_front_meta_rsp      [     SUBS],
    input logic                                        jobs_disp_valid,
    input logic                                        disp_jobs_ready,
    input disp_req_t                                   jobs_disp_req,
    input logic                                        sub_xbar_beat_valid     [     SUBS],
    input rga_integ_pkg::rd_route_t                    sub_xbar_beat_route     [     SUBS],
    input logic                                        source_host_valid       [  SOURCES],
    input logic                                        host_source_ready       [  SOURCES],
    input dec_line_t                                   source_host_line        [  SOURCES],
    input logic                                        source_fill_valid       [  SOURCES],
    input logic                                        fill_source_ready       [  SOURCES],
    input rga_lzd_pkg::lzd_fill_line_t                 source_fill_line        [  SOURCES],
    input logic                                        jobs_lzd_valid          [LZ4_SLOTS],
    input logic                                        lzd_jobs_ready          [LZ4_SLOTS],
    input rga_lzd_pkg::lzd_job_t                       jobs_lzd_job            [LZ4_SLOTS],
    input logic                        [LZ4_SLOTS-1:0] jobs_lzd_open,
    input ticket_t                                     jobs_lzd_ticket         [LZ4_SLOTS],
    input logic                                        xbar_lzd_beat_valid     [LZ4_SLOTS],
    input logic                                        lzd_xbar_beat_ready     [LZ4_SLOTS]
);

  localparam int unsigned LZ4_INDEX_WIDTH = (LZ4_SLOTS > 1) ? $clog2(LZ4_SLOTS) : 1;

  // Fill lines, grants and poison requests hold until taken
  rga_chan_hold_checker #(
      .WIDTH($bits(rga_lzd_pkg::lzd_fill_line_t))
  ) fill_hold (
      .clk(clk),
      .rst_n(rst_n),
      .valid(mem_front_fill_valid),
      .ready(front_mem_fill_ready),
      .payload(mem_front_fill)
  );

  rga_chan_hold_checker #(
      .WIDTH($bits(slab_grant_t))
  ) grant_hold (
      .clk(clk),
      .rst_n(rst_n),
      .valid(mem_comp_grant_valid),
      .ready(comp_mem_grant_ready),
      .payload(mem_comp_grant)
  );

  rga_chan_hold_checker #(
      .WIDTH($bits(rga_top_pkg::top_poison_t))
  ) poison_hold (
      .clk(clk),
      .rst_n(rst_n),
      .valid(mem_front_poison_valid),
      .ready(front_mem_poison_ready),
      .payload(mem_front_poison)
  );

  // Jobs wait for the dispatcher with their ticket fixed
  rga_chan_hold_checker #(
      .WIDTH($bits(disp_req_t))
  ) disp_hold (
      .clk(clk),
      .rst_n(rst_n),
      .valid(jobs_disp_valid),
      .ready(disp_jobs_ready),
      .payload(jobs_disp_req)
  );

  for (genvar sub = 0; sub < SUBS; sub++) begin : g_sub
    logic rsp_valid;
    logic rsp_ready;
    chan_meta_rsp_t rsp;
    logic beat_valid;
    rga_integ_pkg::rd_route_t beat_route;

    assign rsp_valid = mem_front_meta_rsp_valid[sub];
    assign rsp_ready = front_mem_meta_rsp_ready[sub];
    assign rsp = mem_front_meta_rsp[sub];
    assign beat_valid = sub_xbar_beat_valid[sub];
    assign beat_route = sub_xbar_beat_route[sub];

    rga_chan_hold_checker #(
        .WIDTH($bits(chan_meta_rsp_t))
    ) meta_hold (
        .clk(clk),
        .rst_n(rst_n),
        .valid(rsp_valid),
        .ready(rsp_ready),
        .payload(rsp)
    );

    // A decoder beat names a decoder of the pool
    beat_decoder_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        beat_valid && !beat_route.deflate |-> (32'(beat_route.decoder) < LZ4_SLOTS));
  end

  // Every line source holds its line until the merge takes it
  for (genvar source = 0; source < SOURCES; source++) begin : g_source
    logic host_valid;
    logic host_ready;
    dec_line_t host_line;
    logic fill_valid;
    logic fill_ready;
    rga_lzd_pkg::lzd_fill_line_t fill_line;

    assign host_valid = source_host_valid[source];
    assign host_ready = host_source_ready[source];
    assign host_line  = source_host_line[source];
    assign fill_valid = source_fill_valid[source];
    assign fill_ready = fill_source_ready[source];
    assign fill_line  = source_fill_line[source];

    rga_chan_hold_checker #(
        .WIDTH($bits(dec_line_t))
    ) host_line_hold (
        .clk(clk),
        .rst_n(rst_n),
        .valid(host_valid),
        .ready(host_ready),
        .payload(host_line)
    );

    rga_chan_hold_checker #(
        .WIDTH($bits(rga_lzd_pkg::lzd_fill_line_t))
    ) fill_line_hold (
        .clk(clk),
        .rst_n(rst_n),
        .valid(fill_valid),
        .ready(fill_ready),
        .payload(fill_line)
    );
  end

  for (genvar slot = 0; slot < LZ4_SLOTS; slot++) begin : g_slot
    logic [SUBS-1:0] selects;
    logic ticket_match;
    logic beat_taken;

    always_comb begin
      ticket_match = 1'b1;
      for (int sub = 0; sub < SUBS; sub++) begin
        selects[sub] = sub_xbar_beat_valid[sub] && !sub_xbar_beat_route[sub].deflate &&
            (LZ4_INDEX_WIDTH'(sub_xbar_beat_route[sub].decoder) == LZ4_INDEX_WIDTH'(slot));
        if (selects[sub] && (ticket_t'(sub_xbar_beat_route[sub].tag) != jobs_lzd_ticket[slot])) begin
          ticket_match = 1'b0;
        end
      end
    end

    assign beat_taken = xbar_lzd_beat_valid[slot] && lzd_xbar_beat_ready[slot];

    // Beats offered to a decoder belong to the job it was given, and it
    // takes them only while that job is open
    beat_of_job_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        (selects != '0) |-> ticket_match && jobs_lzd_open[slot]);

    beat_taken_open_a :
    assert property (@(posedge clk) disable iff (!rst_n) beat_taken |-> jobs_lzd_open[slot]);

    // One subchannel at a time per decoder
    one_source_a :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(selects));

    logic job_valid;
    logic job_ready;
    rga_lzd_pkg::lzd_job_t job;

    assign job_valid = jobs_lzd_valid[slot];
    assign job_ready = lzd_jobs_ready[slot];
    assign job = jobs_lzd_job[slot];

    rga_chan_hold_checker #(
        .WIDTH($bits(rga_lzd_pkg::lzd_job_t))
    ) job_hold (
        .clk(clk),
        .rst_n(rst_n),
        .valid(job_valid),
        .ready(job_ready),
        .payload(job)
    );
  end

endmodule
