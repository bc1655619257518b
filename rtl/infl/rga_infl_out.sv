// Deflate line release: finished lines wait in a line store until the CRC
// verdicts they depend on are in, so the decode never waits for a verdict.
// A clear loads the verdicts that a next job collected while it waited.
module rga_infl_out
  import rga_infl_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       job_out_clear,
    input  logic                        [SEGMENTS-1:0] job_out_verdict_seen,
    input  logic                        [SEGMENTS-1:0] job_out_verdict_failed,
    input  rga_lzd_pkg::lzd_kind_e                     job_out_kind,
    input  rga_pkg::read_tag_t                         job_out_tag,
    input  rga_pkg::line_t                             job_out_first_line,
    input  rga_pkg::line_t                             job_out_page_line,
    input  rga_pkg::frame_t                            job_out_frame,
    input  chunk_line_t                                job_out_req_line,
    input  chunk_line_t                                job_out_last_line,
    input  logic                                       exec_out_valid_wr,
    output logic                                       out_exec_ready,
    input  infl_line_t                                 exec_out_line_wr,
    input  logic                                       in_out_verdict_valid,
    input  rga_pkg::seg_verdict_t                      in_out_verdict,
    output logic                        [SEGMENTS-1:0] out_verdict_seen,
    output logic                                       out_crc_failed,
    output logic                                       out_job_done,
    output logic                                       out_host_valid,
    input  logic                                       out_host_ready,
    output rga_pkg::dec_line_t                         out_host_line,
    output logic                                       out_fill_valid,
    input  logic                                       out_fill_ready,
    output rga_lzd_pkg::lzd_fill_line_t                out_fill_line,
    input  logic                                       job_out_chunk_last_seen,
    input  seg_t                                       job_out_last_seg,
    input  logic                                       restart_out_verdicts,
    input  logic                                       restart_out_rewind,
    input  seg_t                                       restart_out_seg,
    input  logic                        [         6:0] restart_out_line
);

  logic is_fill;
  logic store_write;
  logic [CHUNK_LINES-1:0] stored;
  seg_t line_seg[CHUNK_LINES];
  logic [CHUNK_LINES-1:0] line_error;
  logic [SEGMENTS-1:0] verdict_failed;
  chunk_line_t release_line;
  chunk_line_t fill_line;
  logic release_pending;
  logic [SEGMENTS-1:0] needed;
  logic [SEGMENTS-1:0] all_needed;
  logic candidate_failed;
  logic candidate_ready;
  logic issue;
  logic held_valid;
  logic held_error;
  chunk_line_t held_line;
  rga_pkg::line_data_t store_data;
  logic release_fire;

  assign is_fill = job_out_kind == rga_lzd_pkg::LZD_FILL;
  assign out_crc_failed = verdict_failed != '0;
  assign out_exec_ready = 1'b1;
  assign store_write = exec_out_valid_wr && (is_fill || (exec_out_line_wr.index == job_out_req_line));

  // Line store
  rga_ram_1r1w #(
      .DEPTH(CHUNK_LINES),
      .WIDTH(rga_pkg::LINE_BITS)
  ) line_store (
      .clk(clk),
      .ram_read(issue),
      .ram_read_addr(release_line),
      .ram_rdata(store_data),
      .ram_write(store_write),
      .ram_write_addr(exec_out_line_wr.index),
      .ram_wdata(exec_out_line_wr.data)
  );

  // Next line to release: in order for a fill, the requested one for a host read
  assign release_line = is_fill ? fill_line : job_out_req_line;
  // A format error may come from a segment that is still being corrected, so
  // error lines wait for the final verdict of every segment
  assign all_needed = job_out_chunk_last_seen ? SEGMENTS'((1 << (int'(job_out_last_seg) + 1)) - 1) : '1;
  assign needed = line_error[release_line] ? all_needed :
      SEGMENTS'((1 << (int'(line_seg[release_line]) + 1)) - 1);
  assign candidate_failed = line_error[release_line] || ((verdict_failed & needed) != '0);
  assign candidate_ready = release_pending && stored[release_line] &&
      (((verdict_failed & needed) != '0) || ((out_verdict_seen & needed) == needed));
  assign issue = candidate_ready && (!held_valid || release_fire);

  // Outputs, with zero data on error
  always_comb begin
    out_host_valid = held_valid && !is_fill;
    out_fill_valid = held_valid && is_fill;
    out_host_line.tag = job_out_tag;
    out_host_line.line = job_out_page_line;
    out_host_line.data = held_error ? '0 : store_data;
    out_host_line.error = held_error;
    out_fill_line.frame = job_out_frame;
    out_fill_line.line = job_out_first_line + rga_pkg::line_t'(held_line);
    out_fill_line.data = held_error ? '0 : store_data;
    out_fill_line.error = held_error;
  end

  assign release_fire = (out_host_valid && out_host_ready) || (out_fill_valid && out_fill_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stored <= '0;
      line_error <= '0;
      fill_line <= '0;
      release_pending <= 1'b0;
      held_valid <= 1'b0;
      held_error <= 1'b0;
      held_line <= '0;
      out_verdict_seen <= '0;
      verdict_failed <= '0;
      out_job_done <= 1'b0;
    end else if (job_out_clear) begin
      stored <= '0;
      line_error <= '0;
      fill_line <= '0;
      release_pending <= 1'b1;
      held_valid <= 1'b0;
      held_error <= 1'b0;
      held_line <= '0;
      out_verdict_seen <= job_out_verdict_seen;
      verdict_failed <= job_out_verdict_failed;
      out_job_done <= 1'b0;
    end else begin
      if (store_write) begin
        stored[exec_out_line_wr.index] <= 1'b1;
        line_error[exec_out_line_wr.index] <= exec_out_line_wr.error;
      end
      if (issue) begin
        held_valid <= 1'b1;
        held_error <= candidate_failed;
        held_line  <= release_line;
        if (!is_fill || (release_line == job_out_last_line)) begin
          release_pending <= 1'b0;
        end else begin
          fill_line <= fill_line + 1'b1;
        end
      end else if (release_fire) begin
        held_valid <= 1'b0;
      end
      if (release_fire && !release_pending && !issue) begin
        out_job_done <= 1'b1;
      end
      // A verdict under correction is not final, and the resend brings
      // another
      if (in_out_verdict_valid && !in_out_verdict.correcting) begin
        out_verdict_seen[in_out_verdict.seg] <= 1'b1;
        if (!in_out_verdict.pass) begin
          verdict_failed[in_out_verdict.seg] <= 1'b1;
        end
      end
      if (restart_out_verdicts) begin
        for (int unsigned seg = 0; seg < SEGMENTS; seg++) begin
          if (seg >= 32'(restart_out_seg)) begin
            out_verdict_seen[seg] <= 1'b0;
            verdict_failed[seg]   <= 1'b0;
          end
        end
      end
      // Lines from the checkpoint's line on, and the chunk's last line, are
      // decoded again
      if (restart_out_rewind) begin
        for (int unsigned line = 0; line < CHUNK_LINES; line++) begin
          if ((7'(line) >= restart_out_line) || (chunk_line_t'(line) == job_out_last_line)) begin
            stored[line] <= 1'b0;
            line_error[line] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (store_write) begin
      line_seg[exec_out_line_wr.index] <= exec_out_line_wr.seg;
    end
  end

endmodule
