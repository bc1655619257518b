// Per-job event trace of the memory side for latency analysis
module rga_top_memory_trace
  import rga_pkg::*;
  import rga_chan_pkg::*;
  import rga_top_memory_pkg::*;
#(
    parameter  rga_cfg_t    CFG       = CFG_DEFAULT,
    localparam int unsigned SUBS      = CFG.subchannels,
    localparam int unsigned LZ4_SLOTS = CFG.lz4_decoders
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input deadline_t                             now,
    input logic                                  front_mem_read_valid,
    input logic                                  mem_front_read_ready,
    input rga_top_pkg::top_read_req_t            front_mem_read,
    input disp_req_t                             jobs_disp_req,
    input logic                                  disp_xbar_lz4_valid,
    input disp_assign_t                          disp_xbar_lz4,
    input logic                       [SUBS-1:0] disp_chan_job_valid,
    input logic                       [SUBS-1:0] disp_chan_job_ready,
    input read_job_t                  [SUBS-1:0] disp_chan_job,
    input logic                                  jobs_lzd_valid      [LZ4_SLOTS],
    input logic                                  lzd_jobs_ready      [LZ4_SLOTS],
    input ticket_t                               jobs_lzd_ticket     [LZ4_SLOTS],
    input logic                                  mem_front_line_valid,
    input dec_line_t                             mem_front_line
);

  bit enabled;
  longint cycle;

  initial enabled = $test$plusargs("LOAD_TRACE");

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
    end
  end

  // Events keyed by ticket, and the line by host tag
  always @(posedge clk) begin
    if (enabled && rst_n) begin
      if (front_mem_read_valid && mem_front_read_ready) begin
        $display("trace %0d accept ticket %0d tag %0d kind %0d mode %0d sub %0d age %0d", cycle,
                 jobs_disp_req.job.tag, front_mem_read.decode.tag, front_mem_read.disp.job.kind,
                 front_mem_read.disp.mode, front_mem_read.disp.sub,
                 deadline_t'(now - front_mem_read.disp.accept_time));
      end
      if (disp_xbar_lz4_valid) begin
        $display("trace %0d assign ticket %0d decoder %0d", cycle, disp_xbar_lz4.tag,
                 disp_xbar_lz4.decoder);
      end
      for (int sub = 0; sub < SUBS; sub++) begin
        if (disp_chan_job_valid[sub] && disp_chan_job_ready[sub]) begin
          $display("trace %0d chan ticket %0d", cycle, disp_chan_job[sub].tag);
        end
      end
      for (int slot = 0; slot < LZ4_SLOTS; slot++) begin
        if (jobs_lzd_valid[slot] && lzd_jobs_ready[slot]) begin
          $display("trace %0d decode ticket %0d", cycle, jobs_lzd_ticket[slot]);
        end
      end
      if (mem_front_line_valid) begin
        $display("trace %0d line tag %0d", cycle, mem_front_line.tag);
      end
    end
  end

endmodule
