// rga_lzc testbench: drives pages and records beats and histograms for check_lzc.py
module tb_lzc;
  import rga_pkg::*;
  import rga_lzc_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned MAX_PAGES = 64;
  localparam int unsigned PHASE_WATCHDOG = 200000;
  localparam int unsigned RESET_PAGES = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  // Device under test
  logic job_valid;
  logic job_ready;
  evict_job_t job;
  logic line_valid;
  logic line_ready;
  evict_line_t line;
  logic beat_valid;
  logic beat_ready;
  lz_beat_t beat;
  lzc_side_t side;
  logic hist_read;
  hist_addr_t hist_addr;
  hist_counts_t hist_counts;
  logic hist_done_valid;
  hist_done_t hist_done;
  logic hist_release;

  rga_lzc dut (
      .clk(clk),
      .rst_n(rst_n),
      .pbuf_lzc_job_valid(job_valid),
      .pbuf_lzc_job_ready(job_ready),
      .pbuf_lzc_job(job),
      .pbuf_lzc_line_valid(line_valid),
      .pbuf_lzc_line_ready(line_ready),
      .pbuf_lzc_line(line),
      .lzc_enc_beat_valid(beat_valid),
      .lzc_enc_beat_ready(beat_ready),
      .lzc_enc_beat(beat),
      .lzc_enc_side(side),
      .enc_lzc_hist_read(hist_read),
      .enc_lzc_hist_addr(hist_addr),
      .lzc_enc_hist_counts(hist_counts),
      .lzc_enc_hist_done_valid(hist_done_valid),
      .lzc_enc_hist_done(hist_done),
      .enc_lzc_hist_release(hist_release)
  );

  // Test pages and phase settings
  logic [LINE_BITS-1:0] page_lines[MAX_PAGES*LINES_PER_PAGE];
  int page_total;
  int backpressure_pages;
  int phase;
  int phase_pages;
  int job_rate;
  int line_rate;
  int ready_rate;
  int dump;
  longint cycle;

  always @(posedge clk) cycle <= cycle + 1;

  // Job and line drivers; valid and data hold until the transfer
  int job_sent;
  int line_sent;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid  <= 1'b0;
      line_valid <= 1'b0;
      job_sent   <= 0;
      line_sent  <= 0;
    end else begin
      int next_job;
      int next_line;
      next_job  = job_sent + int'(job_valid && job_ready);
      next_line = line_sent + int'(line_valid && line_ready);
      job_sent  <= next_job;
      line_sent <= next_line;
      if (!job_valid || job_ready) begin
        job_valid <= (next_job < phase_pages) && ($urandom_range(99) < job_rate);
        job <= '{page: page_t'(phase * 4096 + next_job), frame: frame_t'(next_job)};
      end
      if (!line_valid || line_ready) begin
        line_valid <= (next_line < phase_pages * LINES_PER_PAGE) && ($urandom_range(
            99
        ) < line_rate);
        line <= '{
            data: page_lines[next_line],
            line: line_t'(next_line % LINES_PER_PAGE),
            last: (next_line % LINES_PER_PAGE) == LINES_PER_PAGE - 1
        };
      end
    end
  end

  // Input and output sinks
  int lines_seen;
  longint first_line_cycle;
  longint last_line_cycle;
  int beats_seen;
  longint first_beat_cycle;
  longint last_beat_cycle;

  always @(posedge clk) begin
    if (rst_n && line_valid && line_ready) begin
      if (lines_seen == 0) first_line_cycle = cycle;
      last_line_cycle = cycle;
      lines_seen++;
    end
  end

  always @(posedge clk) begin
    beat_ready <= ($urandom_range(99) < ready_rate);
    if (rst_n && beat_valid && beat_ready) begin
      $fwrite(dump, "B %0d %0d %0d %0d %0d %0d %h %h %h %0d\n", phase, beat.beat, beat.last,
              side.zero, side.job.page, side.job.frame, beat.data, beat.lane_4k, beat.lane_1k,
              cycle);
      if (beats_seen == 0) first_beat_cycle = cycle;
      last_beat_cycle = cycle;
      beats_seen++;
    end
  end

  // Matches as found, before shaping, to measure what shaping costs
  int parsed_pages;

  always @(posedge clk) begin
    if (!rst_n) begin
      parsed_pages <= 0;
    end else if (dut.pipe_advance && dut.beat_valid_s[12]) begin
      for (int slot = 0; slot < EVENTS_PER_BEAT; slot++) begin
        if (dut.events_4k_s12[slot].valid) begin
          $fwrite(dump, "S %0d %0d %0d %0d %0d\n", phase, parsed_pages,
                  dut.events_4k_s12[slot].start, dut.events_4k_s12[slot].finish,
                  dut.events_4k_s12[slot].distance);
        end
      end
      if (dut.beat_info_s[12].last) parsed_pages <= parsed_pages + 1;
    end
  end

  // Histogram reader: every closed histogram is read whole, one word per cycle,
  // and a page is released once its 4 KB set has been read, after a random
  // delay of up to release_delay cycles
  hist_done_t done_queue[$];
  logic reading;
  logic read_data_valid;
  hist_addr_t read_addr_q;
  hist_totals_t read_totals;
  int release_delay;
  int release_wait[$];
  int release_stalls;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_queue.delete();
      release_wait.delete();
      reading <= 1'b0;
      hist_read <= 1'b0;
      hist_release <= 1'b0;
      read_data_valid <= 1'b0;
    end else begin
      if (hist_done_valid) done_queue.push_back(hist_done);
      read_data_valid <= hist_read;
      read_addr_q <= hist_addr;
      if (read_data_valid) begin
        $fwrite(dump, "H %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", phase, read_addr_q.page_select,
                read_addr_q.set, read_addr_q.word, hist_counts[0], hist_counts[1], hist_counts[2],
                hist_counts[3], read_totals.litlen, read_totals.distance);
        if (read_addr_q.set == 0 && read_addr_q.word == HIST_WORD_WIDTH'(HIST_WORDS - 1)) begin
          release_wait.push_back(release_delay == 0 ? 0 : $urandom_range(release_delay));
        end
      end
      hist_release <= 1'b0;
      if (release_wait.size() != 0) begin
        if (release_wait[0] == 0) begin
          void'(release_wait.pop_front());
          hist_release <= 1'b1;
        end else begin
          release_wait[0]--;
        end
      end
      hist_read <= 1'b0;
      if (reading) begin
        hist_read <= 1'b1;
        hist_addr.word <= hist_addr.word + 1'b1;
        if (hist_addr.word == HIST_WORD_WIDTH'(HIST_WORDS - 2)) reading <= 1'b0;
      end else if (done_queue.size() != 0 && !hist_read) begin
        hist_done_t next_done;
        next_done = done_queue.pop_front();
        hist_read <= 1'b1;
        hist_addr <= '{page_select: next_done.page_select, set: next_done.set, word: '0};
        read_totals <= next_done.totals;
        reading <= 1'b1;
      end
    end
  end

  // Cycles in which the histogram counters held the beats back
  always @(posedge clk) begin
    if (!rst_n) begin
      release_stalls <= 0;
    end else if (dut.hist_hold_q && dut.hist.count_1k.counting_q) begin
      release_stalls <= release_stalls + 1;
    end
  end

  task automatic run_phase(input int pages, input string name);
    longint start;
    start = cycle;
    while (beats_seen < pages * LZC_BEATS_PER_PAGE) begin
      @(posedge clk);
      if (cycle - start > PHASE_WATCHDOG) begin
        $fatal(1, "tb_lzc: watchdog expired in phase %s after %0d beats", name, beats_seen);
      end
    end
    repeat (800) @(posedge clk);
    $fwrite(dump, "T %0d %0d %0d %0d %0d %0d\n", phase, pages, first_beat_cycle, last_beat_cycle,
            first_line_cycle, last_line_cycle);
    $display(
        "tb_lzc: phase %s: %0d pages out, %0d cycles from first to last beat, %0d held by histograms",
        name, pages, last_beat_cycle - first_beat_cycle + 1, release_stalls);
  endtask

  task automatic restart(input int next_phase, input int pages, input int job_percent,
                         input int line_percent, input int ready_percent, input int delay);
    @(negedge clk);
    rst_n = 1'b0;
    $fwrite(dump, "R %0d\n", next_phase);
    repeat (3) @(negedge clk);
    phase = next_phase;
    phase_pages = pages;
    job_rate = job_percent;
    line_rate = line_percent;
    ready_rate = ready_percent;
    release_delay = delay;
    beats_seen = 0;
    lines_seen = 0;
    rst_n = 1'b1;
  endtask

  initial begin
    string pages_path;
    string dump_path;
    if (!$value$plusargs(
            "pages=%s", pages_path
        ) || !$value$plusargs(
            "count=%d", page_total
        ) || !$value$plusargs(
            "dump=%s", dump_path
        )) begin
      $fatal(1, "tb_lzc: needs +pages= +count= +dump=");
    end
    if (page_total > MAX_PAGES) $fatal(1, "tb_lzc: too many pages");
    if (!$value$plusargs("backpressure_pages=%d", backpressure_pages)) begin
      backpressure_pages = page_total;
    end
    $readmemh(pages_path, page_lines, 0, page_total * LINES_PER_PAGE - 1);
    dump = $fopen(dump_path, "w");
    cycle = 0;
    phase = 0;
    phase_pages = 0;
    ready_rate = 100;

    // Reset in mid-traffic, during the third page
    restart(0, RESET_PAGES, 80, 70, 60, 0);
    repeat (1500) @(posedge clk);
    $display("tb_lzc: reset after %0d beats out", beats_seen);

    // Full rate, valid in the first cycle after reset
    restart(1, page_total, 100, 100, 100, 0);
    run_phase(page_total, "full-rate");

    // Random gaps on every interface and late histogram releases, over the
    // first pages only to keep the run short
    restart(2, backpressure_pages, 60, 70, 55, 1500);
    run_phase(backpressure_pages, "backpressure");

    $fwrite(dump, "E\n");
    $fclose(dump);
    $finish;
  end

endmodule
