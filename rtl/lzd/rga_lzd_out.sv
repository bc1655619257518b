// LZ4 decoder line release
//
// Every completed line is kept in a 64-line store until each CRC segment it
// was decoded from has passed, so the decode never waits for a verdict. Lines
// are released in order (a host read releases only its requested line) from
// the store, or straight from the write-back stage when they are released the
// cycle they complete. After a format error the rest of the chunk is released
// as error lines.
module rga_lzd_out
  import rga_lzd_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 job_out_clear,
    input  lzd_job_t                             job_out_job,
    input  logic                                 gather_out_line_valid_wb,
    input  lzd_out_line_t                        gather_out_line_wb,
    input  logic                                 gather_out_abort_wb,
    input  logic                  [         6:0] gather_out_abort_line_wb,
    input  logic                                 gather_out_final_wb,
    input  logic                                 gather_out_early_valid_ga,
    input  lzd_out_line_t                        gather_out_early_line_ga,
    input  logic                                 gather_out_early_final_ga,
    input  logic                                 in_out_verdict_valid,
    input  rga_pkg::seg_verdict_t                in_out_verdict,
    input  logic                                 job_out_judged,
    input  logic                                 restart_out_clear,
    input  logic                                 restart_out_load,
    input  seg_t                                 restart_out_seg,
    input  logic                  [         6:0] restart_out_lines_complete,
    output logic                  [         6:0] out_lines_complete,
    output logic                  [SEGMENTS-1:0] out_verdict_seen,
    output logic                                 out_job_stop,
    output logic                                 out_job_done,
    output logic                                 out_host_valid,
    input  logic                                 out_host_ready,
    output rga_pkg::dec_line_t                   out_host_line,
    output logic                                 out_fill_valid,
    input  logic                                 out_fill_ready,
    output lzd_fill_line_t                       out_fill_line
);

  localparam int unsigned STORE_LINES = HISTORY_LINES;

  logic [6:0] line_count;
  logic [5:0] req_local;
  logic host_job;

  logic [SEGMENTS-1:0] verdict_pass;
  logic [SEGMENTS-1:0] verdict_fail;
  logic final_seen;
  logic aborted;
  logic [6:0] abort_line;
  logic [6:0] lines_complete;
  logic [6:0] release_count;
  logic [6:0] release_line;
  logic released_all;
  seg_t line_seg[STORE_LINES];

  logic out_valid;
  logic out_error;
  logic out_from_store;
  logic [5:0] out_line;
  rga_pkg::line_data_t out_data;
  rga_pkg::line_data_t store_data;
  logic out_pop;
  logic stage_free;

  assign line_count = job_out_job.chunk_len[12:6];
  assign req_local = job_out_job.req_line - job_out_job.first_line;
  assign host_job = (job_out_job.kind == LZD_HOST_READ);
  assign release_line = host_job ? {1'b0, req_local} : release_count;

  // Line store
  logic store_read;

  rga_ram_1r1w #(
      .DEPTH(STORE_LINES),
      .WIDTH(rga_pkg::LINE_BITS)
  ) line_store (
      .clk(clk),
      .ram_read(store_read),
      .ram_read_addr(release_line[5:0]),
      .ram_rdata(store_data),
      .ram_write(gather_out_line_valid_wb),
      .ram_write_addr(gather_out_line_wb.line),
      .ram_wdata(gather_out_line_wb.data)
  );

  // Release rule for the next line in order
  logic final_now;
  logic [SEGMENTS-1:0] needed_store;
  logic [SEGMENTS-1:0] needed_bypass;
  logic release_last;
  logic release_complete;
  logic store_failed;
  logic store_passed;
  logic store_ready;
  logic store_error;
  logic bypass_failed;
  logic bypass_passed;
  logic bypass;
  logic bypass_error;
  logic final_early;
  logic [SEGMENTS-1:0] verdict_pass_now;
  logic [SEGMENTS-1:0] verdict_fail_now;

  always_comb begin
    verdict_pass_now = verdict_pass;
    verdict_fail_now = verdict_fail;
    if (in_out_verdict_valid && !restart_out_clear) begin
      if (in_out_verdict.pass) begin
        verdict_pass_now[in_out_verdict.seg] = 1'b1;
      end else if (!in_out_verdict.correcting) begin
        verdict_fail_now[in_out_verdict.seg] = 1'b1;
      end
    end
  end

  assign final_now = final_seen || gather_out_final_wb;
  assign release_last = (release_line == line_count - 1'b1);
  assign release_complete = (release_line < lines_complete);
  assign needed_store = segments_through(line_seg[release_line[5:0]]);
  assign needed_bypass = segments_through(gather_out_early_line_ga.seg);
  assign store_failed = |(verdict_fail & needed_store);
  assign store_passed = &(verdict_pass | ~needed_store);
  assign bypass_failed = |(verdict_fail_now & needed_bypass);
  assign bypass_passed = &(verdict_pass_now | ~needed_bypass);

  assign store_ready = !released_all &&
      ((release_complete && (store_failed || (store_passed && (!release_last || final_now || aborted)))) ||
       (!release_complete && aborted && job_out_judged && (release_line >= abort_line)));
  assign store_error = !release_complete || store_failed || (release_last && !final_now);

  // A line is taken straight from the gather stage in the cycle it
  // completes, with the verdicts and the final or error flag of that cycle
  // counted as the write-back stage would count them a cycle later
  assign final_early = final_now || gather_out_early_final_ga;
  assign bypass = gather_out_early_valid_ga && !released_all && !aborted && !gather_out_abort_wb &&
      ({1'b0, gather_out_early_line_ga.line} == release_line) &&
      (bypass_failed || (bypass_passed && (!release_last || final_early)));
  assign bypass_error = bypass_failed;

  assign stage_free = !out_valid || out_pop;
  assign store_read = stage_free && !bypass && store_ready && !store_error;
  assign out_pop = (out_host_valid && out_host_ready) || (out_fill_valid && out_fill_ready);

  // Output stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_error <= 1'b0;
      out_from_store <= 1'b0;
      out_line <= '0;
    end else if (job_out_clear) begin
      out_valid <= 1'b0;
      out_error <= 1'b0;
      out_from_store <= 1'b0;
      out_line <= '0;
    end else if (stage_free) begin
      out_valid <= bypass || store_ready;
      out_error <= bypass ? bypass_error : store_error;
      out_from_store <= !bypass;
      out_line <= release_line[5:0];
    end
  end

  always_ff @(posedge clk) begin
    if (stage_free && bypass) begin
      out_data <= gather_out_early_line_ga.data;
    end
  end

  assign out_host_valid = out_valid && host_job;
  assign out_fill_valid = out_valid && !host_job;

  always_comb begin
    out_host_line = '0;
    out_host_line.tag = job_out_job.tag;
    out_host_line.line = job_out_job.first_line + out_line;
    out_host_line.error = out_error;
    out_host_line.data = out_error ? '0 : (out_from_store ? store_data : out_data);
    out_fill_line = '0;
    out_fill_line.frame = job_out_job.frame;
    out_fill_line.line = job_out_job.first_line + out_line;
    out_fill_line.error = out_error;
    out_fill_line.data = out_error ? '0 : (out_from_store ? store_data : out_data);
  end

  // Decode control
  // The chunk's last line also needs the final sequence, so a host read of
  // that line decodes on until the final sequence or an error has been seen
  assign out_job_stop = aborted || (host_job && (lines_complete > {1'b0, req_local}) &&
                                    (({1'b0, req_local} != line_count - 1'b1) || final_seen));
  assign out_job_done = released_all && !out_valid;

  // Job progress
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      final_seen <= 1'b0;
      aborted <= 1'b0;
      abort_line <= '0;
      lines_complete <= '0;
      release_count <= '0;
      released_all <= 1'b0;
    end else if (job_out_clear) begin
      final_seen <= 1'b0;
      aborted <= 1'b0;
      abort_line <= '0;
      lines_complete <= '0;
      release_count <= '0;
      released_all <= 1'b0;
    end else if (restart_out_load) begin
      final_seen <= 1'b0;
      aborted <= 1'b0;
      abort_line <= '0;
      lines_complete <= restart_out_lines_complete;
    end else begin
      if (gather_out_final_wb) begin
        final_seen <= 1'b1;
      end
      if (gather_out_abort_wb && !aborted) begin
        aborted <= 1'b1;
        abort_line <= gather_out_abort_line_wb;
      end
      if (gather_out_line_valid_wb) begin
        lines_complete <= {1'b0, gather_out_line_wb.line} + 1'b1;
      end
      if (stage_free && (bypass || store_ready)) begin
        release_count <= release_count + 1'b1;
        if (host_job || (release_line + 1'b1 == line_count)) begin
          released_all <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (gather_out_line_valid_wb) begin
      line_seg[gather_out_line_wb.line] <= gather_out_line_wb.seg;
    end
  end

  // Verdicts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_pass <= '0;
      verdict_fail <= '0;
      out_verdict_seen <= '0;
    end else if (job_out_clear) begin
      verdict_pass <= '0;
      verdict_fail <= '0;
      out_verdict_seen <= '0;
    end else if (restart_out_clear) begin
      for (int seg = 0; seg < SEGMENTS; seg++) begin
        if (seg_t'(seg) >= restart_out_seg) begin
          verdict_pass[seg] <= 1'b0;
          verdict_fail[seg] <= 1'b0;
          out_verdict_seen[seg] <= 1'b0;
        end
      end
    end else if (in_out_verdict_valid) begin
      // A failure under correction is neither a pass nor a final failure, so
      // the lines that depend on it wait for the restart
      if (in_out_verdict.pass) begin
        verdict_pass[in_out_verdict.seg] <= 1'b1;
        out_verdict_seen[in_out_verdict.seg] <= 1'b1;
      end else if (!in_out_verdict.correcting) begin
        verdict_fail[in_out_verdict.seg] <= 1'b1;
        out_verdict_seen[in_out_verdict.seg] <= 1'b1;
      end
    end
  end

  assign out_lines_complete = lines_complete;

  function automatic logic [SEGMENTS-1:0] segments_through(input seg_t seg);
    return SEGMENTS'((1 << (int'(seg) + 1)) - 1);
  endfunction

endmodule
