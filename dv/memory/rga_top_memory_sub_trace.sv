// Per-job event trace of one subchannel for latency analysis
module rga_top_memory_sub_trace
  import rga_pkg::*;
  import rga_chan_pkg::*;
  import rga_integ_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input sub_t         sub,
    input logic         host_load,
    input read_job_t    host_job,
    input logic         grant_host,
    input logic         grant_write,
    input logic         host_cand_valid,
    input logic         chan_integ_valid,
    input logic         chan_integ_ready,
    input stripe_beat_t chan_integ_beat,
    input read_job_t    chan_integ_job,
    input logic         integ_beat_valid,
    input logic         integ_beat_ready,
    input dec_beat_t    integ_beat,
    input rd_route_t    integ_beat_route
);

  bit enabled;
  longint cycle;
  logic job_start_q;

  initial enabled = $test$plusargs("LOAD_TRACE");

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
    end
  end

  // A job's first decoder beat follows the last beat of the one before
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_start_q <= 1'b1;
    end else if (integ_beat_valid && integ_beat_ready) begin
      job_start_q <= integ_beat.chunk_last;
    end
  end

  always @(posedge clk) begin
    if (enabled && rst_n) begin
      if (host_load) begin
        $display("trace %0d expand ticket %0d sub %0d", cycle, host_job.tag, sub);
      end
      if (chan_integ_valid && chan_integ_ready && chan_integ_beat.first) begin
        $display("trace %0d stripe ticket %0d", cycle, chan_integ_job.tag);
      end
      if (integ_beat_valid && integ_beat_ready && job_start_q) begin
        $display("trace %0d beat ticket %0d", cycle, integ_beat_route.tag);
      end
      if (grant_write && host_cand_valid) begin
        $display("trace %0d write_over_read sub %0d", cycle, sub);
      end
    end
  end

endmodule
