// rga_lzd unit testbench
//
// Drives change at the falling edge and handshakes are sampled half a cycle
// later, so the testbench never races the design at the rising edge.
module rga_lzd_tb;
  timeunit 1ns; timeprecision 100ps;
  import rga_lzd_pkg::*;

  localparam int MAX_JOBS = 2048;
  localparam int MAX_BLOCK_BYTES = 2 * 1024 * 1024;
  localparam int MAX_EXPECT_BYTES = 4 * 1024 * 1024;
  localparam int JOB_FIELDS = 20;
  localparam int JOB_WATCHDOG_CYCLES = 30000;
  localparam int CODE_DATA = 0;
  localparam int CODE_ERROR = 1;
  localparam int MODE_TIMING = 1;
  localparam int MODE_SHAPED = 2;
  localparam int MODE_REPORT = 4;
  localparam int MODE_DIRECTED = 8;
  localparam int NO_FAIL = 4;

  // Job fields, in the order gen_vectors.py writes them
  localparam int F_KIND = 0;
  localparam int F_CHUNK_LEN = 1;
  localparam int F_FIRST_LINE = 2;
  localparam int F_REQ_LINE = 3;
  localparam int F_FRAME = 4;
  localparam int F_TAG = 5;
  localparam int F_BLOCK_OFFSET = 6;
  localparam int F_BLOCK_LEN = 7;
  localparam int F_EXPECT_OFFSET = 8;
  localparam int F_SEGMENTS = 9;
  localparam int F_SEG_END = 10;
  localparam int F_MODE = 14;
  localparam int F_FAIL_SEG = 15;
  localparam int F_RESET_CYCLE = 16;
  localparam int F_TAIL_DELAY = 17;
  localparam int F_RESTART_SEG = 18;
  localparam int F_RESTART_PLAN = 19;

  // Restart plans: how often the restart segment fails under correction
  // before it passes, or before it fails for good
  localparam int RESTART_NONE = 0;
  localparam int RESTART_ONCE = 1;
  localparam int RESTART_TWICE = 2;
  localparam int RESTART_FINAL = 3;
  localparam int MAX_PASSES = 3;
  localparam int CORRUPT_BYTES = 3;

  logic clk;
  logic rst_n;

  logic disp_lzd_job_valid;
  logic lzd_disp_job_ready;
  lzd_job_t disp_lzd_job;
  logic integ_lzd_beat_valid;
  logic lzd_integ_beat_ready;
  rga_pkg::dec_beat_t integ_lzd_beat;
  logic integ_lzd_verdict_valid;
  rga_pkg::seg_verdict_t integ_lzd_verdict;
  logic lzd_host_line_valid;
  logic host_lzd_line_ready;
  rga_pkg::dec_line_t lzd_host_line;
  logic lzd_pbuf_fill_valid;
  logic pbuf_lzd_fill_ready;
  lzd_fill_line_t lzd_pbuf_fill;

  rga_lzd dut (
      .clk(clk),
      .rst_n(rst_n),
      .disp_lzd_job_valid(disp_lzd_job_valid),
      .lzd_disp_job_ready(lzd_disp_job_ready),
      .disp_lzd_job(disp_lzd_job),
      .integ_lzd_beat_valid(integ_lzd_beat_valid),
      .lzd_integ_beat_ready(lzd_integ_beat_ready),
      .integ_lzd_beat(integ_lzd_beat),
      .integ_lzd_verdict_valid(integ_lzd_verdict_valid),
      .integ_lzd_verdict(integ_lzd_verdict),
      .lzd_host_line_valid(lzd_host_line_valid),
      .host_lzd_line_ready(host_lzd_line_ready),
      .lzd_host_line(lzd_host_line),
      .lzd_pbuf_fill_valid(lzd_pbuf_fill_valid),
      .pbuf_lzd_fill_ready(pbuf_lzd_fill_ready),
      .lzd_pbuf_fill(lzd_pbuf_fill)
  );

  // Test vectors
  int job_count;
  int jobs[MAX_JOBS][JOB_FIELDS];
  logic [7:0] block_mem[MAX_BLOCK_BYTES];
  logic [7:0] expect_mem[MAX_EXPECT_BYTES];
  logic [31:0] line_mem[MAX_JOBS*64];

  // Run state shared by the drivers and monitors
  int cycle;
  int current;
  logic job_live;
  logic abandon;
  logic timing_mode;
  int first_beat_cycle;
  logic first_beat_seen;
  logic [3:0] seg_sent;
  logic [3:0] verdict_sent;
  int passes;
  int input_pass;
  int verdict_passes_done;
  int restarts_done;
  int restart_jobs;
  int token_restarts;
  int open_restarts;
  int kept_restarts;
  int worst_restart_wait;
  int restart_offered;
  int corrupt_pos[MAX_PASSES][CORRUPT_BYTES];
  logic [7:0] corrupt_value[MAX_PASSES][CORRUPT_BYTES];
  int fill_next;
  int host_seen;
  int failures;
  int lines_checked;
  int shaped_lines;
  int worst_shaped_margin;
  int report_lines;
  int report_late_lines;
  int worst_report_margin;
  int directed_lines;
  int directed_late_lines;
  int worst_directed_margin;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // How each restart was taken: at a token, inside a literal run, or with
  // no rewind at all
  always @(posedge clk) begin
    if (rst_n && dut.restart_clear) begin
      if (!dut.restart_load) kept_restarts++;
      else if (dut.restart_rewind.open) open_restarts++;
      else token_restarts++;
    end
  end

  always @(negedge clk) begin
    if ($test$plusargs("trace_cycles") && job_live) begin
      $display(
          "c%0d in=%0d/%0d wp=%0d rel=%0d mk=%0d cur=%0d take=%0d st=%0d q=%0d fire=%0d pos=%0d lanes=%0d pop=%0d",
          cycle - first_beat_cycle, integ_lzd_beat_valid, lzd_integ_beat_ready,
          dut.stream_write_pos, dut.release_pos, dut.mark_pick_limit_mk, dut.pick_parse_cursor,
          dut.parse_pick_take, dut.parse.state_p, dut.queue_count, dut.sched.fire,
          dut.sched.out_pos_sc, dut.sched.out_pos_next - dut.sched.out_pos_sc, dut.sched_queue_pop);
    end
  end

  // Half a cycle after the falling edge, just before the rising edge
  task automatic settle();
    @(negedge clk);
    #0.5;
  endtask

  function automatic void fail(string message);
    failures++;
    if (failures <= 20) begin
      $display("lzd: FAIL job %0d: %s", current, message);
    end
  endfunction

  function automatic int field(int index);
    return jobs[current][index];
  endfunction

  function automatic logic [31:0] line_info(int line);
    return line_mem[current*64+line];
  endfunction

  // Checks one released line against the expected outcome and the deadline
  function automatic void check_line(int local_line, logic error, rga_pkg::line_data_t data);
    logic [31:0] info;
    int code;
    int deadline;
    int elapsed;
    logic [511:0] expected;
    info = line_info(local_line);
    code = int'(info[1:0]);
    deadline = int'(info[31:16]);
    for (int index = 0; index < 64; index++) begin
      expected[index*8+:8] = expect_mem[field(F_EXPECT_OFFSET)+local_line*64+index];
    end
    lines_checked++;
    if (code == CODE_ERROR && !error) begin
      fail($sformatf("line %0d released without the expected error", local_line));
    end
    if (code == CODE_DATA && error) begin
      fail($sformatf("line %0d released with an unexpected error", local_line));
    end
    if (!error && data != expected) begin
      fail($sformatf("line %0d data mismatch", local_line));
    end
    // A line with data must not leave before the verdicts of the segments it was decoded from
    for (int seg = 0; seg <= int'(info[3:2]); seg++) begin
      if (!error && !verdict_sent[seg]) begin
        fail($sformatf("line %0d released before the verdict of segment %0d", local_line, seg));
      end
    end
    if (timing_mode && first_beat_seen && deadline != 0) begin
      elapsed = cycle - first_beat_cycle;
      if ((field(F_MODE) & MODE_SHAPED) != 0) begin
        shaped_lines++;
        if (deadline - elapsed < worst_shaped_margin) begin
          worst_shaped_margin = deadline - elapsed;
        end
        if (elapsed > deadline) begin
          fail($sformatf(
               "line %0d out after %0d cycles, bound C(p)+10 = %0d", local_line, elapsed, deadline
               ));
        end
      end else if ((field(F_MODE) & MODE_DIRECTED) != 0) begin
        directed_lines++;
        if (elapsed > deadline) begin
          directed_late_lines++;
        end
        if (deadline - elapsed < worst_directed_margin) begin
          worst_directed_margin = deadline - elapsed;
        end
      end else if ((field(F_MODE) & MODE_REPORT) != 0) begin
        report_lines++;
        if (elapsed > deadline) begin
          report_late_lines++;
        end
        if (deadline - elapsed < worst_report_margin) begin
          worst_report_margin = deadline - elapsed;
        end
      end
    end
  endfunction

  // Output monitors
  always @(negedge clk) begin
    #0.5;
    if (rst_n && lzd_host_line_valid && host_lzd_line_ready) begin
      if (!job_live || abandon) begin
        if (!abandon) fail("host line with no job");
      end else if (field(F_KIND) != 0) begin
        fail("host line on a fill job");
      end else if (host_seen != 0) begin
        fail("second host line");
      end else begin
        host_seen++;
        if (int'(lzd_host_line.line) != field(F_REQ_LINE)) begin
          fail($sformatf("host line %0d, requested %0d", lzd_host_line.line, field(F_REQ_LINE)));
        end
        if (int'(lzd_host_line.tag) != field(F_TAG)) begin
          fail("host line tag");
        end
        check_line(field(F_REQ_LINE) - field(F_FIRST_LINE), lzd_host_line.error,
                   lzd_host_line.data);
      end
    end
    if (rst_n && lzd_pbuf_fill_valid && pbuf_lzd_fill_ready) begin
      if (!job_live || abandon) begin
        if (!abandon) fail("fill line with no job");
      end else if (field(F_KIND) != 1) begin
        fail("fill line on a host job");
      end else begin
        if (int'(lzd_pbuf_fill.line) != field(F_FIRST_LINE) + fill_next) begin
          fail($sformatf(
               "fill line %0d, expected %0d", lzd_pbuf_fill.line, field(F_FIRST_LINE) + fill_next));
        end
        if (int'(lzd_pbuf_fill.frame) != field(F_FRAME)) begin
          fail("fill frame");
        end
        check_line(fill_next, lzd_pbuf_fill.error, lzd_pbuf_fill.data);
        fill_next++;
      end
    end
  end

  // Output backpressure
  always @(negedge clk) begin
    host_lzd_line_ready <= timing_mode ? 1'b1 : ($urandom_range(0, 99) < 70);
    pbuf_lzd_fill_ready <= timing_mode ? 1'b1 : ($urandom_range(0, 99) < 70);
  end

  // Stream byte as sent in one pass, with the planned corruption
  function automatic logic [7:0] sent_byte(int pass, int position);
    logic [7:0] value;
    value = block_mem[field(F_BLOCK_OFFSET)+position];
    for (int index = 0; index < CORRUPT_BYTES; index++) begin
      if (corrupt_pos[pass][index] == position) value = value ^ corrupt_value[pass][index];
    end
    return value;
  endfunction

  // Segment 0 starts at byte 0
  function automatic int seg_start(int seg);
    return (seg == 0) ? 0 : field(F_SEG_END + seg - 1);
  endfunction

  // Every pass but the last of a restart plan corrupts the restart segment,
  // and a final failure corrupts the last pass too
  task automatic plan_corruption();
    int seg;
    int start;
    int finish;
    for (int pass = 0; pass < MAX_PASSES; pass++) begin
      for (int index = 0; index < CORRUPT_BYTES; index++) begin
        corrupt_pos[pass][index]   = -1;
        corrupt_value[pass][index] = '0;
      end
    end
    if (field(F_RESTART_PLAN) == RESTART_NONE) return;
    seg = field(F_RESTART_SEG);
    start = seg_start(seg);
    finish = field(F_SEG_END + seg);
    if (finish == start) return;
    for (int pass = 0; pass < passes; pass++) begin
      if (pass == passes - 1 && field(F_RESTART_PLAN) != RESTART_FINAL) break;
      for (int index = 0; index < CORRUPT_BYTES; index++) begin
        corrupt_pos[pass][index]   = $urandom_range(start, finish - 1);
        corrupt_value[pass][index] = 8'($urandom_range(1, 255));
      end
    end
  endtask

  // Compressed bytes in beats that never cross a segment end. A resend
  // starts at the restart segment once every verdict of the pass before it
  // is out.
  task automatic drive_input();
    int segments;
    int start;
    int finish;
    int position;
    int count;
    int first_seg;
    segments = field(F_SEGMENTS);
    for (int pass = 0; pass < passes; pass++) begin
      first_seg = (pass == 0) ? 0 : field(F_RESTART_SEG);
      if (pass != 0) begin
        while (verdict_passes_done < pass && !abandon) @(negedge clk);
        repeat ($urandom_range(0, 40)) @(negedge clk);
        if (abandon) return;
        for (int seg = first_seg; seg < segments; seg++) seg_sent[seg] = 1'b0;
      end
      input_pass = pass;
      for (int seg = first_seg; seg < segments; seg++) begin
        start = seg_start(seg);
        finish = field(F_SEG_END + seg);
        position = start;
        do begin
          count = finish - position;
          if (count > 64) count = 64;
          if (!timing_mode && count > 1) count = $urandom_range(1, count);
          // A tail delay holds back the chunk's last byte on its own
          if (field(
                  F_TAIL_DELAY
              ) != 0 && seg == segments - 1 && position + count == finish && count > 1) begin
            count--;
          end
          integ_lzd_beat = '0;
          for (int index = 0; index < count; index++) begin
            integ_lzd_beat.data[index*8+:8] = sent_byte(pass, position + index);
          end
          integ_lzd_beat.count = 7'(count);
          integ_lzd_beat.seg = 2'(seg);
          integ_lzd_beat.seg_last = (position + count == finish);
          integ_lzd_beat.chunk_last = integ_lzd_beat.seg_last && (seg == segments - 1);
          integ_lzd_beat.restart = (pass != 0) && (seg == first_seg) && (position == start);
          if (integ_lzd_beat.chunk_last && field(F_TAIL_DELAY) != 0) begin
            repeat (field(F_TAIL_DELAY)) @(negedge clk);
          end
          integ_lzd_beat_valid = 1'b1;
          restart_offered = cycle;
          #0.5;
          while (!lzd_integ_beat_ready && !abandon) settle();
          if (abandon) return;
          if (integ_lzd_beat.restart && cycle - restart_offered > worst_restart_wait) begin
            worst_restart_wait = cycle - restart_offered;
          end
          if (!first_beat_seen) begin
            first_beat_seen  = 1'b1;
            first_beat_cycle = cycle;
          end
          // The segments of a resend are judged again
          if (integ_lzd_beat.restart) begin
            restarts_done++;
            for (int later = first_seg; later < 4; later++) verdict_sent[later] = 1'b0;
          end
          if (integ_lzd_beat.seg_last) seg_sent[seg] = 1'b1;
          @(negedge clk);
          integ_lzd_beat_valid = 1'b0;
          position += count;
          if (!timing_mode && $urandom_range(0, 99) < 25) begin
            repeat ($urandom_range(1, 6)) @(negedge clk);
          end
        end while (position < finish);
      end
    end
  endtask

  // One verdict per segment and pass, after its last byte, in order
  task automatic drive_verdicts();
    int   segments;
    int   first_seg;
    logic passed;
    logic correcting;
    segments = field(F_SEGMENTS);
    for (int pass = 0; pass < passes; pass++) begin
      first_seg = (pass == 0) ? 0 : field(F_RESTART_SEG);
      while (input_pass < pass && !abandon) @(negedge clk);
      for (int seg = first_seg; seg < segments; seg++) begin
        if (timing_mode) begin
          while (!first_beat_seen && !abandon) @(negedge clk);
        end else begin
          while (!seg_sent[seg] && !abandon) @(negedge clk);
          repeat ($urandom_range(0, 30)) @(negedge clk);
        end
        if (abandon) return;
        passed = 1'b1;
        correcting = 1'b0;
        if (field(F_RESTART_PLAN) == RESTART_NONE) begin
          passed = (seg != field(F_FAIL_SEG));
        end else if (seg == field(F_RESTART_SEG) && pass < passes - 1) begin
          passed = 1'b0;
          correcting = 1'b1;
        end else if (seg == field(F_RESTART_SEG) && field(F_RESTART_PLAN) == RESTART_FINAL) begin
          passed = 1'b0;
        end
        integ_lzd_verdict_valid = 1'b1;
        integ_lzd_verdict.seg = 2'(seg);
        integ_lzd_verdict.pass = passed;
        integ_lzd_verdict.correcting = correcting;
        @(negedge clk);
        if (!correcting) verdict_sent[seg] = 1'b1;
        integ_lzd_verdict_valid = 1'b0;
      end
      verdict_passes_done = pass + 1;
    end
  endtask

  task automatic run_job(int number);
    int start_cycle;
    int reset_cycle;
    int lines;
    current = number;
    timing_mode = (field(F_MODE) & MODE_TIMING) != 0;
    first_beat_seen = 1'b0;
    seg_sent = '0;
    verdict_sent = '0;
    input_pass = 0;
    verdict_passes_done = 0;
    case (field(
        F_RESTART_PLAN
    ))
      RESTART_ONCE:  passes = 2;
      RESTART_TWICE: passes = 3;
      RESTART_FINAL: passes = 2;
      default:       passes = 1;
    endcase
    if (passes > 1) restart_jobs++;
    plan_corruption();
    fill_next = 0;
    host_seen = 0;
    abandon = 1'b0;
    reset_cycle = field(F_RESET_CYCLE);
    lines = field(F_CHUNK_LEN) / 64;

    // Job handshake
    disp_lzd_job.tag = 8'(field(F_TAG));
    disp_lzd_job.kind = (field(F_KIND) == 0) ? LZD_HOST_READ : LZD_FILL;
    disp_lzd_job.first_line = 6'(field(F_FIRST_LINE));
    disp_lzd_job.req_line = 6'(field(F_REQ_LINE));
    disp_lzd_job.chunk_len = 13'(field(F_CHUNK_LEN));
    disp_lzd_job.frame = 8'(field(F_FRAME));
    disp_lzd_job_valid = 1'b1;
    #0.5;
    while (!lzd_disp_job_ready) settle();
    @(negedge clk);
    disp_lzd_job_valid = 1'b0;
    job_live = 1'b1;
    start_cycle = cycle;

    fork
      drive_input();
      drive_verdicts();
      begin
        // Wait for the decoder to come back to idle, or reset it mid-job
        settle();
        while (!lzd_disp_job_ready && !abandon) begin
          if (reset_cycle != 0 && cycle - start_cycle >= reset_cycle) begin
            abandon = 1'b1;
            rst_n   = 1'b0;
          end else if (cycle - start_cycle > JOB_WATCHDOG_CYCLES) begin
            fail("watchdog expired");
            $fatal(1, "lzd: FAIL watchdog expired in job %0d", current);
          end else begin
            settle();
          end
        end
        if (reset_cycle != 0 && !abandon) begin
          abandon = 1'b1;
          rst_n   = 1'b0;
        end
      end
    join
    integ_lzd_beat_valid = 1'b0;
    integ_lzd_verdict_valid = 1'b0;

    if (abandon) begin
      repeat (2) @(negedge clk);
      rst_n = 1'b1;
      job_live = 1'b0;
      return;
    end
    job_live = 1'b0;
    if (field(F_KIND) == 0 && host_seen != 1) begin
      fail("host line missing");
    end
    if (field(F_KIND) == 1 && fill_next != lines) begin
      fail($sformatf("%0d of %0d fill lines", fill_next, lines));
    end
  endtask

  string vector_dir;
  int file;
  int status;

  initial begin
    rst_n = 1'b0;
    disp_lzd_job_valid = 1'b0;
    disp_lzd_job = '0;
    integ_lzd_beat_valid = 1'b0;
    integ_lzd_beat = '0;
    integ_lzd_verdict_valid = 1'b0;
    integ_lzd_verdict = '0;
    job_live = 1'b0;
    abandon = 1'b0;
    timing_mode = 1'b0;
    cycle = 0;
    failures = 0;
    restarts_done = 0;
    restart_jobs = 0;
    token_restarts = 0;
    open_restarts = 0;
    kept_restarts = 0;
    worst_restart_wait = 0;
    lines_checked = 0;
    shaped_lines = 0;
    worst_shaped_margin = 1 << 30;
    report_lines = 0;
    report_late_lines = 0;
    worst_report_margin = 1 << 30;
    directed_lines = 0;
    directed_late_lines = 0;
    worst_directed_margin = 1 << 30;

    if (!$value$plusargs("vectors=%s", vector_dir)) vector_dir = "build/lzd/vectors";
    file = $fopen({vector_dir, "/jobs.txt"}, "r");
    if (file == 0) begin
      $display("lzd: FAIL cannot open %s/jobs.txt", vector_dir);
      $finish;
    end
    job_count = 0;
    while (!$feof(
        file
    ) && job_count < MAX_JOBS) begin
      status = 0;
      for (int index = 0; index < JOB_FIELDS; index++) begin
        status += $fscanf(file, "%d", jobs[job_count][index]);
      end
      if (status == JOB_FIELDS) job_count++;
    end
    $fclose(file);
    if ($test$plusargs("trace_jobs")) $display("lzd: %0d jobs read", job_count);
    $readmemh({vector_dir, "/blocks.hex"}, block_mem);
    $readmemh({vector_dir, "/expect.hex"}, expect_mem);
    $readmemh({vector_dir, "/lines.hex"}, line_mem);

    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    for (int number = 0; number < job_count; number++) begin
      if ($test$plusargs("trace_jobs")) $display("lzd: job %0d at cycle %0d", number, cycle);
      run_job(number);
    end
    repeat (10) @(posedge clk);

    $display("lzd: %0d jobs, %0d lines checked", job_count, lines_checked);
    $display(
        "lzd: shaped streams, %0d lines: worst margin %0d cycles against C(p)+10 (target >= 0)",
        shaped_lines, worst_shaped_margin);
    $display(
        "lzd: lz4 library streams, %0d lines: %0d later than C(p)+10, worst margin %0d cycles (figure only)",
        report_lines, report_late_lines, worst_report_margin);
    $display(
        "lzd: directed streams, %0d lines: %0d later than C(p)+10, worst margin %0d cycles (figure only)",
        directed_lines, directed_late_lines, worst_directed_margin);
    $display(
        "lzd: parser stopped at each of %0d format errors (target: no queue write after the error)",
        dut.parse.parse_stop_checker.format_errors);
    $display("lzd: %0d restarts in %0d jobs with a corrected segment", restarts_done, restart_jobs);
    $display("lzd: restarts at a token %0d, inside a literal run %0d, without a rewind %0d",
             token_restarts, open_restarts, kept_restarts);
    $display("lzd: restart beat accepted at most %0d cycles after it was offered",
             worst_restart_wait);
    if (failures == 0 && job_count > 0 && shaped_lines > 0 && token_restarts > 0 &&
        open_restarts > 0 &&
        dut.parse.parse_stop_checker.format_errors > 0) begin
      $display("lzd: PASS");
      $finish;
    end else begin
      $fatal(1, "lzd: FAIL (%0d failures)", failures);
    end
  end

endmodule
