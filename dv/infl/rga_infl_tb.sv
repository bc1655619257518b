// rga_infl testbench: zlib streams, malformed streams, verdicts, backpressure and resets
module rga_infl_tb;
  import rga_pkg::*;
  import rga_infl_pkg::*;

  localparam rga_cfg_t CFG = CFG_DEFAULT;
  localparam int unsigned LANES = CFG.deflate_lanes;
  localparam int unsigned WATCHDOG_CYCLES = 20000;
  localparam int unsigned ERROR_LIMIT = 200;
  localparam int unsigned KIND_HOST = 0;
  localparam int unsigned MODE_FULL_RATE = 1;
  localparam int unsigned CODE_DATA = 0;
  localparam int unsigned CODE_ERROR = 1;
  localparam int unsigned NO_FAIL = 4;

  logic clk;
  logic rst_n;
  logic disp_infl_job_valid[LANES];
  logic infl_disp_job_ready[LANES];
  rga_lzd_pkg::lzd_job_t disp_infl_job[LANES];
  logic integ_infl_beat_valid[LANES];
  logic infl_integ_beat_ready[LANES];
  dec_beat_t integ_infl_beat[LANES];
  logic integ_infl_verdict_valid[LANES];
  seg_verdict_t integ_infl_verdict[LANES];
  logic ecc_infl_failing_valid[LANES];
  seg_t ecc_infl_failing_seg[LANES];
  logic infl_host_line_valid[LANES];
  logic host_infl_line_ready[LANES];
  dec_line_t infl_host_line[LANES];
  logic infl_pbuf_fill_valid[LANES];
  logic pbuf_infl_fill_ready[LANES];
  rga_lzd_pkg::lzd_fill_line_t infl_pbuf_fill[LANES];
  logic infl_disp_job_done[LANES];
  logic [FORMAT_INCR_WIDTH-1:0] infl_csr_format_incr;
  logic [FORMAT_COUNT_WIDTH-1:0] infl_csr_format_errors;
  fmt_error_e infl_csr_format_kind;

  rga_infl #(
      .CFG(CFG)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .disp_infl_job_valid(disp_infl_job_valid),
      .infl_disp_job_ready(infl_disp_job_ready),
      .disp_infl_job(disp_infl_job),
      .integ_infl_beat_valid(integ_infl_beat_valid),
      .infl_integ_beat_ready(infl_integ_beat_ready),
      .integ_infl_beat(integ_infl_beat),
      .integ_infl_verdict_valid(integ_infl_verdict_valid),
      .integ_infl_verdict(integ_infl_verdict),
      .ecc_infl_failing_valid(ecc_infl_failing_valid),
      .ecc_infl_failing_seg(ecc_infl_failing_seg),
      .infl_host_line_valid(infl_host_line_valid),
      .host_infl_line_ready(host_infl_line_ready),
      .infl_host_line(infl_host_line),
      .infl_pbuf_fill_valid(infl_pbuf_fill_valid),
      .pbuf_infl_fill_ready(pbuf_infl_fill_ready),
      .infl_pbuf_fill(infl_pbuf_fill),
      .infl_disp_job_done(infl_disp_job_done),
      .infl_csr_format_incr(infl_csr_format_incr),
      .infl_csr_format_errors(infl_csr_format_errors),
      .infl_csr_format_kind(infl_csr_format_kind)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  longint unsigned cycle;
  always @(posedge clk) cycle <= cycle + 1;

  // Run watchdog: a sender whose beat is never taken waits without a
  // per-job limit, so the run ends once no job has ended for too long
  longint unsigned job_end_cycle;
  always @(posedge clk) begin
    if (cycle - job_end_cycle > 4 * WATCHDOG_CYCLES) begin
      $display("infl: FAIL (no job ended for %0d cycles, cycle %0d)", 4 * WATCHDOG_CYCLES, cycle);
      $finish;
    end
  end

  // Jobs read from the vector file
  typedef struct {
    int kind;
    int chunk_len;
    int first_line;
    int req_line;
    int segments;
    int mode;
    int fail_seg;
    int fault;
    int bytes;
    int lines;
    int idle;
    int restart_seg;
    int restart_rounds;
    string label;
    int byte_start;
    int line_start;
  } job_t;

  job_t jobs[$];
  byte_t stream_bytes[$];
  int line_index[$];
  int line_code[$];
  int line_deadline[$];
  line_data_t line_data[$];

  int errors;
  int lines_checked;
  int jobs_done;
  int worst_idle_margin_1k;
  int worst_idle_margin_4k;
  int worst_symbol_margin;
  int symbol_misses;
  int symbol_lines;
  int faults_expected;
  int next_job;
  int header_cycles_worst;
  int table_cycles_worst;
  logic abort;

  // A broken decoder can keep every later job busy until its watchdog, so
  // the run ends once the error count says enough
  task automatic fail(input string text);
    errors++;
    if (errors < 400) $display("infl: ERROR %s (cycle %0d)", text, cycle);
    if (errors >= ERROR_LIMIT) begin
      $display("infl: FAIL (stopped after %0d errors)", errors);
      $finish;
    end
  endtask

  task automatic read_vectors(input string path);
    int file;
    int status;
    string word;
    file = $fopen(path, "r");
    if (file == 0) begin
      $display("infl: ERROR cannot open %s", path);
      $finish;
    end
    while (!$feof(
        file
    )) begin
      job_t job;
      status = $fscanf(file, "%s", word);
      if (status != 1) break;
      if (word != "job") begin
        $display("infl: ERROR unparsed vector word %s", word);
        $finish;
      end
      status = $fscanf(
          file,
          "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %s",
          job.kind,
          job.kind,
          job.chunk_len,
          job.first_line,
          job.req_line,
          job.segments,
          job.mode,
          job.fail_seg,
          job.fault,
          job.bytes,
          job.lines,
          job.idle,
          job.restart_seg,
          job.restart_rounds,
          job.label
      );
      if (status != 15) begin
        $display("infl: ERROR unparsed job line");
        $finish;
      end
      job.byte_start = stream_bytes.size();
      job.line_start = line_index.size();
      for (int beat = 0; beat < (job.bytes + 63) / 64; beat++) begin
        logic [511:0] data;
        status = $fscanf(file, "%h", data);
        for (int index = 0; index < 64 && beat * 64 + index < job.bytes; index++) begin
          stream_bytes.push_back(data[8*index+:8]);
        end
      end
      for (int line = 0; line < job.lines; line++) begin
        int index;
        int code;
        int deadline;
        line_data_t data;
        status = $fscanf(file, "%d %d %d %h", index, code, deadline, data);
        if (status != 4) begin
          $display("infl: ERROR unparsed line record");
          $finish;
        end
        line_index.push_back(index);
        line_code.push_back(code);
        line_deadline.push_back(deadline);
        line_data.push_back(data);
      end
      jobs.push_back(job);
    end
    $fclose(file);
  endtask

  // Jobs taken and ended per lane, and the format error kind at each end
  localparam int unsigned END_RECORDS = 64;
  int accept_count[LANES];
  int done_count[LANES];
  int done_kind[LANES][END_RECORDS];
  longint unsigned first_beat_at[];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_done
    always @(posedge clk) begin
      if (!rst_n) begin
        done_count[lane] <= 0;
      end else if (infl_disp_job_done[lane]) begin
        done_kind[lane][done_count[lane]%END_RECORDS] <=
            dut.g_lane[lane].lane_decoder.lane_format_error ?
            int'(dut.g_lane[lane].lane_decoder.lane_format_error_kind) : 0;
        done_count[lane] <= done_count[lane] + 1;
      end
    end
  end

  // Job handshake on one lane, returning the job's place among the lane's jobs
  task automatic offer_job(input int lane, input int number, output int place);
    job_t job;
    job = jobs[number];
    if (job.fault != 0) faults_expected++;
    disp_infl_job[lane] <= '{
        tag: read_tag_t'(number),
        kind: (job.kind == KIND_HOST) ? rga_lzd_pkg::LZD_HOST_READ : rga_lzd_pkg::LZD_FILL,
        first_line: line_t'(job.first_line),
        req_line: line_t'(job.req_line),
        chunk_len: chunk_len_t'(job.chunk_len),
        frame: frame_t'(number)
    };
    disp_infl_job_valid[lane] <= 1'b1;
    do @(posedge clk); while (!(disp_infl_job_valid[lane] && infl_disp_job_ready[lane]) && !abort);
    disp_infl_job_valid[lane] <= 1'b0;
    place = accept_count[lane];
    accept_count[lane]++;
    first_beat_at[number] = cycle;
  endtask

  // Passes of one job: the first from segment 0, then one resend per round
  // from the restart segment, each after every verdict of the pass before it
  task automatic send_passes(input int lane, input int number);
    job_t job;
    int seg_size;
    int seg_first[4];
    int seg_last_byte[4];
    int verdict_due[4];
    bit random_mode;
    bit first_seen;
    job = jobs[number];
    random_mode = job.mode != MODE_FULL_RATE;
    first_seen = 1'b0;
    seg_size = (job.bytes + job.segments - 1) / job.segments;
    for (int seg = 0; seg < job.segments; seg++) begin
      seg_first[seg] = (seg * seg_size < job.bytes) ? seg * seg_size : job.bytes;
      seg_last_byte[seg] = ((seg + 1) * seg_size < job.bytes) ? (seg + 1) * seg_size : job.bytes;
      verdict_due[seg] = -1;
    end
    for (int pass = 0; pass <= job.restart_rounds && !abort; pass++) begin
      int from_seg;
      bit corrupt;
      bit early;
      from_seg = (pass == 0) ? 0 : job.restart_seg;
      corrupt = (job.restart_rounds != 0) &&
          ((pass < job.restart_rounds) || (job.fail_seg == job.restart_seg));
      // Every other corrected job names its failing segment early, as the
      // error path does, once the segment's first beat is in and only while
      // the job is the lane's current one
      early = (pass < job.restart_rounds) && (number % 2 == 0);
      for (int seg = from_seg; seg < job.segments; seg++) verdict_due[seg] = -1;
      if (pass != 0) repeat ($urandom_range(40)) @(posedge clk);
      fork
        // Beats, segment by segment
        begin
          for (int seg = from_seg; seg < job.segments && !abort; seg++) begin
            int position;
            position = seg_first[seg];
            do begin
              int count;
              dec_beat_t beat;
              count = seg_last_byte[seg] - position;
              if (count > 64) count = 64;
              if (random_mode && count > 1) count = 1 + $urandom_range(count - 1);
              if (random_mode) begin
                int gap;
                gap = ($urandom_range(3) == 0) ? $urandom_range(4) : 0;
                repeat (gap) @(posedge clk);
              end
              beat = '0;
              for (int index = 0; index < count; index++) begin
                int place;
                byte_t value;
                place = position + index;
                value = stream_bytes[job.byte_start+place];
                // The failing segment's first, middle and last bytes
                if (corrupt && seg == job.restart_seg &&
                    (place == seg_first[seg] || place == seg_last_byte[seg] - 1 ||
                     place == (seg_first[seg] + seg_last_byte[seg]) / 2)) begin
                  value = value ^ 8'h5a;
                end
                beat.data[8*index+:8] = value;
              end
              beat.count = 7'(count);
              beat.seg = 2'(seg);
              beat.seg_last = (position + count == seg_last_byte[seg]);
              beat.chunk_last = beat.seg_last && (seg == job.segments - 1);
              beat.restart = (pass != 0) && (position == seg_first[from_seg]);
              integ_infl_beat[lane] <= beat;
              integ_infl_beat_valid[lane] <= 1'b1;
              do
              @(posedge clk);
              while (!(integ_infl_beat_valid[lane] && infl_integ_beat_ready[lane]) && !abort);
              if (!first_seen) begin
                first_seen = 1'b1;
                first_beat_at[number] = cycle - 1;
              end
              // An aborted beat stays up until the reset, as a real sender's would
              if (abort) break;
              if (early && (seg == job.restart_seg) && (position == seg_first[seg]) &&
                  !lane_next_held[lane]) begin
                ecc_infl_failing_seg[lane]   <= 2'(seg);
                ecc_infl_failing_valid[lane] <= 1'b1;
                early_sent[lane]++;
                fork
                  begin
                    @(posedge clk);
                    ecc_infl_failing_valid[lane] <= 1'b0;
                  end
                join_none
              end
              integ_infl_beat_valid[lane] <= 1'b0;
              position += count;
              if (beat.seg_last) begin
                verdict_due[seg] = int'(cycle) + (random_mode ? $urandom_range(30) : 0);
              end
            end while (position < seg_last_byte[seg] && !abort);
          end
        end
        // Verdicts, in segment order once due
        begin
          for (int seg = from_seg; seg < job.segments && !abort; seg++) begin
            bit correcting;
            while ((verdict_due[seg] < 0 || int'(cycle) < verdict_due[seg]) && !abort)
            @(posedge clk);
            correcting = (job.restart_rounds != 0) && (seg == job.restart_seg) &&
                (pass < job.restart_rounds);
            integ_infl_verdict[lane] <= '{
                seg: 2'(seg),
                pass: !correcting && (seg != job.fail_seg),
                correcting: correcting
            };
            integ_infl_verdict_valid[lane] <= 1'b1;
            @(posedge clk);
            integ_infl_verdict_valid[lane] <= 1'b0;
          end
        end
      join
    end
  endtask

  // Lines of one job in order, then its end and format error kind
  task automatic check_lines(input int lane, input int number, input int place,
                             input bit check_timing);
    job_t job;
    longint unsigned start_cycle;
    int lines_seen;
    bit random_mode;
    job = jobs[number];
    random_mode = job.mode != MODE_FULL_RATE;
    start_cycle = cycle;
    lines_seen = 0;
    while (lines_seen < job.lines && !abort) begin
      logic fire;
      logic error;
      line_data_t data;
      int line;
      host_infl_line_ready[lane] <= !random_mode || ($urandom_range(1) == 0);
      pbuf_infl_fill_ready[lane] <= !random_mode || ($urandom_range(1) == 0);
      @(posedge clk);
      if (cycle - start_cycle > WATCHDOG_CYCLES) begin
        fail($sformatf("job %0d (%s) watchdog", number, job.label));
        break;
      end
      fire = 1'b0;
      if (infl_host_line_valid[lane] && host_infl_line_ready[lane]) begin
        fire  = 1'b1;
        error = infl_host_line[lane].error;
        data  = infl_host_line[lane].data;
        line  = int'(infl_host_line[lane].line) - job.first_line;
        if (job.kind != KIND_HOST) fail($sformatf("job %0d host line on a fill", number));
        if (infl_host_line[lane].tag != read_tag_t'(number)) fail("host tag");
        if (int'(infl_host_line[lane].line) != job.req_line) fail("host line number");
      end
      if (infl_pbuf_fill_valid[lane] && pbuf_infl_fill_ready[lane]) begin
        fire  = 1'b1;
        error = infl_pbuf_fill[lane].error;
        data  = infl_pbuf_fill[lane].data;
        line  = int'(infl_pbuf_fill[lane].line) - job.first_line;
        if (job.kind == KIND_HOST) fail($sformatf("job %0d fill line on a host read", number));
        if (infl_pbuf_fill[lane].frame != frame_t'(number)) fail("fill frame");
      end
      if (fire) begin
        int entry;
        int code;
        int elapsed;
        entry = job.line_start + lines_seen;
        code = line_code[entry];
        elapsed = int'(cycle - 1 - first_beat_at[number]);
        lines_checked++;
        if (line != line_index[entry]) begin
          fail($sformatf(
               "job %0d (%s) line %0d out of order, expected %0d",
               number,
               job.label,
               line,
               line_index[entry]
               ));
        end else if (code == CODE_DATA && (error || data != line_data[entry])) begin
          fail($sformatf(
               "job %0d (%s) line %0d: error %0d or data differs", number, job.label, line, error));
        end else if (code == CODE_ERROR && (!error || data != '0)) begin
          fail($sformatf("job %0d (%s) line %0d: expected an error line", number, job.label, line));
        end else if (error && data != '0) begin
          fail("error line with data");
        end
        if (check_timing && job.idle != 0 && code == CODE_DATA) begin
          int margin;
          margin = job.idle - elapsed;
          if (margin < 0) begin
            fail($sformatf(
                 "job %0d (%s) line %0d released %0d cycles after the first beat, bound %0d",
                 number,
                 job.label,
                 line,
                 elapsed,
                 job.idle
                 ));
          end
          if (job.chunk_len == 1024 && margin < worst_idle_margin_1k) worst_idle_margin_1k = margin;
          if (job.chunk_len == 4096 && margin < worst_idle_margin_4k) worst_idle_margin_4k = margin;
          symbol_lines++;
          if (line_deadline[entry] - elapsed < worst_symbol_margin) begin
            worst_symbol_margin = line_deadline[entry] - elapsed;
          end
          if (elapsed > line_deadline[entry]) symbol_misses++;
        end
        lines_seen++;
      end
    end
    host_infl_line_ready[lane] <= 1'b0;
    pbuf_infl_fill_ready[lane] <= 1'b0;
    // The job has ended once the lane says so
    while (done_count[lane] <= place && !abort) begin
      @(posedge clk);
      if (cycle - start_cycle > WATCHDOG_CYCLES) begin
        fail($sformatf("job %0d (%s) never ended", number, job.label));
        break;
      end
    end
    if (!abort && job.fault != 0 && done_kind[lane][place%END_RECORDS] != job.fault) begin
      fail($sformatf(
           "job %0d (%s) format error %0d, expected %0d",
           number,
           job.label,
           done_kind[lane][place%END_RECORDS],
           job.fault
           ));
    end
    if (!abort) jobs_done++;
    job_end_cycle = cycle;
  endtask

  // One job alone on one lane
  task automatic run_job(input int lane, input int number, input bit check_timing);
    int place;
    offer_job(lane, number, place);
    if (abort) return;
    fork
      send_passes(lane, number);
      check_lines(lane, number, place, check_timing);
    join
  endtask

  // Rewinds of lane 0 by kind: drop, whole job, header prefix, code lengths
  // and symbols. Every kind must occur.
  int rewinds[5];
  always @(posedge clk) begin
    if (rst_n && dut.g_lane[0].lane_decoder.restart_rewind) begin
      rewinds[int'(dut.g_lane[0].lane_decoder.restart_rewind_kind)]++;
    end
  end

  // Order cases of the next job on lane 0: jobs taken while busy, a next job
  // offered while the current one waits for a correction, a next job's resend
  // held until it becomes current, and rewinds of jobs that came in as next
  int   order_next_taken;
  int   order_offer_correcting;
  int   order_next_resend;
  int   order_rewind_after_swap;
  logic order_resend_before;
  logic order_via_swap;
  always @(posedge clk) begin
    if (!rst_n) begin
      order_resend_before <= 1'b0;
      order_via_swap <= 1'b0;
    end else begin
      if (dut.g_lane[0].lane_decoder.next_take) order_next_taken++;
      if (integ_infl_verdict_valid[0] && integ_infl_verdict[0].correcting &&
          disp_infl_job_valid[0] && dut.g_lane[0].lane_decoder.job_active &&
          !dut.g_lane[0].lane_decoder.next_held) begin
        order_offer_correcting++;
      end
      order_resend_before <= integ_infl_beat_valid[0] && integ_infl_beat[0].restart &&
          dut.g_lane[0].lane_decoder.next_held;
      if (integ_infl_beat_valid[0] && integ_infl_beat[0].restart &&
          dut.g_lane[0].lane_decoder.next_held && !order_resend_before) begin
        order_next_resend++;
      end
      if (dut.g_lane[0].lane_decoder.swap) order_via_swap <= 1'b1;
      else if (dut.g_lane[0].lane_decoder.job_start) order_via_swap <= 1'b0;
      if (dut.g_lane[0].lane_decoder.restart_rewind && order_via_swap) order_rewind_after_swap++;
    end
  end

  // Lanes holding a next job, for the early failing segment, and decodes
  // held at a failing segment on lane 0
  logic lane_next_held[LANES];
  int unsigned early_sent[LANES];
  int unsigned holds;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_next_held
    assign lane_next_held[lane] = dut.g_lane[lane].lane_decoder.next_held;
  end

  logic hold_before;
  always @(posedge clk) begin
    hold_before <= rst_n && dut.g_lane[0].lane_decoder.decode_hold;
    if (rst_n && dut.g_lane[0].lane_decoder.decode_hold && !hold_before) holds++;
  end

  // The per-cycle increments must add up to the count
  int format_incr_total;
  always @(posedge clk) begin
    if (!rst_n) format_incr_total <= 0;
    else format_incr_total <= format_incr_total + int'(infl_csr_format_incr);
  end

  // Format errors as they happen, on request
  for (genvar lane = 0; lane < LANES; lane++) begin : g_fault
    always @(posedge clk) begin
      if (dut.g_lane[lane].lane_decoder.lane_format_error && $test$plusargs("trace")) begin
        $display("infl: lane %0d format error %0d at cycle %0d", lane,
                 dut.g_lane[lane].lane_decoder.lane_format_error_kind, cycle);
      end
    end
  end

  // Header and table cycles of lane 0, from its first beat and from the
  // header's last code-length symbol, for jobs taken by an idle lane
  longint unsigned lane_first_beat;
  longint unsigned lane_tables_start;
  logic lane_first_seen;
  logic lane_rewound;
  logic ready_before;
  always @(posedge clk) begin
    if (!dut.g_lane[0].lane_decoder.job_active || dut.g_lane[0].lane_decoder.next_take) begin
      lane_first_seen <= 1'b0;
      lane_rewound <= dut.g_lane[0].lane_decoder.next_take;
    end else if (dut.g_lane[0].lane_decoder.swap) begin
      lane_rewound <= 1'b1;
    end else if (dut.g_lane[0].lane_decoder.restart_rewind) begin
      lane_rewound <= 1'b1;
    end else if (integ_infl_beat_valid[0] && infl_integ_beat_ready[0] && !lane_first_seen) begin
      lane_first_seen <= 1'b1;
      lane_first_beat <= cycle;
    end
    if (dut.g_lane[0].lane_decoder.header.state == 3 &&
        dut.g_lane[0].lane_decoder.header.bits_ready &&
        !dut.g_lane[0].lane_decoder.header.run_error &&
        dut.g_lane[0].lane_decoder.header.run_end ==
        dut.g_lane[0].lane_decoder.header.litlen_total + dut.g_lane[0].lane_decoder.header.dist_total)
      lane_tables_start <= cycle;
    ready_before <= dut.g_lane[0].lane_decoder.header.header_decode_ready;
    if ($test$plusargs(
            "trace_tables"
        ) && dut.g_lane[0].lane_decoder.header.header_decode_ready && !ready_before) begin
      for (int length = 1; length <= 15; length++) begin
        $display("infl: length %0d count %0d first %0d dist count %0d", length,
                 dut.g_lane[0].lane_decoder.header.litlen_count[length],
                 dut.g_lane[0].lane_decoder.header.header_decode_litlen_sum.first[length],
                 dut.g_lane[0].lane_decoder.header.dist_count[length]);
      end
      for (int symbol = 0; symbol < 30; symbol++) begin
        $display("infl: distance %0d code %h mask %h", symbol,
                 dut.g_lane[0].lane_decoder.header.header_decode_dist_match[symbol].code,
                 dut.g_lane[0].lane_decoder.header.header_decode_dist_match[symbol].mask);
      end
      for (int symbol = 0; symbol < 286; symbol++) begin
        if (dut.g_lane[0].lane_decoder.header.litlen_slot[symbol].len != 0)
          $display(
              "infl: symbol %0d len %0d rank %0d",
              symbol,
              dut.g_lane[0].lane_decoder.header.litlen_slot[symbol].len,
              dut.g_lane[0].lane_decoder.header.litlen_slot[symbol].rank
          );
      end
    end
    // A header that failed is ready too, and its fault reaches the decode a
    // cycle later, so it is left out by the fault flag
    if (dut.g_lane[0].lane_decoder.header.header_decode_ready && !ready_before &&
        !dut.g_lane[0].lane_decoder.header.header_decode_error &&
        !dut.g_lane[0].lane_decoder.decode.stopped && !lane_rewound) begin
      if (int'(cycle - lane_first_beat) > header_cycles_worst) begin
        header_cycles_worst = int'(cycle - lane_first_beat);
      end
      if (int'(cycle - lane_tables_start) > table_cycles_worst) begin
        table_cycles_worst = int'(cycle - lane_tables_start);
      end
    end
  end

  always @(posedge clk) begin
    if ($test$plusargs("trace_canon") && dut.g_lane[0].lane_decoder.header.canon.state == 1) begin
      $display("canon cycle %0d length %0d count %0d code %0d hstate %0d", cycle,
               dut.g_lane[0].lane_decoder.header.canon.length,
               dut.g_lane[0].lane_decoder.header.canon.count_now,
               dut.g_lane[0].lane_decoder.header.canon.code,
               dut.g_lane[0].lane_decoder.header.state);
    end
  end

  always @(posedge clk) begin
    if ($test$plusargs(
            "trace_decode"
        ) && cycle < 400 && dut.g_lane[0].lane_decoder.job_active) begin
      $display(
          "dec %0d pos %0d avail %0d step %0d cons %0d out %0d q %0d xpos %0d pv %0d emit %0d held %0d",
          cycle, dut.g_lane[0].lane_decoder.bits_read_pos, dut.g_lane[0].lane_decoder.bits_avail,
          dut.g_lane[0].lane_decoder.decode.step, dut.g_lane[0].lane_decoder.decode_bits_consume,
          dut.g_lane[0].lane_decoder.decode.out_total, dut.g_lane[0].lane_decoder.queue_count,
          dut.g_lane[0].lane_decoder.exec.out_pos, dut.g_lane[0].lane_decoder.exec.piece_valid,
          dut.g_lane[0].lane_decoder.exec.emit, dut.g_lane[0].lane_decoder.out.held_valid);
    end
  end

  // Three runners per lane, each its own initial block: one offers jobs, one
  // sends their beats and verdicts, and one checks their lines. An untimed
  // job is offered as soon as the job before it was taken, so the lane must
  // hold it off until every beat and final verdict of that job is in. A
  // timed job is offered only to an idle lane. When runners were forked from
  // one loop, their calls shared the arguments in the simulator.
  logic lanes_start = 1'b0;
  int   lanes_done;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_runner
    int pass_queue  [$];
    int line_queue  [$];
    int place_queue [$];
    bit offers_done;
    int passes_sent;

    initial begin
      offers_done = 1'b0;
      passes_sent = 0;
      wait (lanes_start);
      while (next_job < jobs.size()) begin
        int number;
        int place;
        number = next_job;
        next_job++;
        if (jobs[number].idle != 0) begin
          while (done_count[lane] != accept_count[lane] || passes_sent != accept_count[lane])
          @(posedge clk);
        end
        offer_job(lane, number, place);
        pass_queue.push_back(number);
        line_queue.push_back(number);
        place_queue.push_back(place);
      end
      offers_done = 1'b1;
    end

    initial begin
      wait (lanes_start);
      forever begin
        int number;
        wait (pass_queue.size() != 0);
        number = pass_queue.pop_front();
        send_passes(lane, number);
        passes_sent++;
      end
    end

    initial begin
      wait (lanes_start);
      forever begin
        int number;
        int place;
        wait (line_queue.size() != 0 || offers_done);
        if (line_queue.size() == 0) break;
        number = line_queue.pop_front();
        place  = place_queue.pop_front();
        check_lines(lane, number, place, 1'b1);
      end
      lanes_done++;
    end
  end

  // Back-to-back jobs on one lane: each job is offered once the one before
  // it has sent its last verdict, either as a next job or only after the
  // one before it has ended
  int stream_jobs  [$];
  int stream_taken [$];
  int stream_places[$];

  task automatic run_stream(input int lane, input bit overlap, output longint unsigned cycles);
    longint unsigned start;
    start = cycle;
    stream_taken.delete();
    stream_places.delete();
    fork
      begin
        foreach (stream_jobs[index]) begin
          int place;
          if (!overlap) begin
            while (done_count[lane] != accept_count[lane]) @(posedge clk);
          end
          offer_job(lane, stream_jobs[index], place);
          stream_places.push_back(place);
          stream_taken.push_back(stream_jobs[index]);
          send_passes(lane, stream_jobs[index]);
        end
      end
      begin
        for (int index = 0; index < stream_jobs.size(); index++) begin
          wait (stream_taken.size() > index);
          check_lines(lane, stream_taken[index], stream_places[index], 1'b0);
        end
      end
    join
    cycles = cycle - start;
  endtask

  task automatic reset_pulse();
    rst_n <= 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      disp_infl_job_valid[lane] <= 1'b0;
      integ_infl_beat_valid[lane] <= 1'b0;
      integ_infl_verdict_valid[lane] <= 1'b0;
      ecc_infl_failing_valid[lane] <= 1'b0;
      host_infl_line_ready[lane] <= 1'b0;
      pbuf_infl_fill_ready[lane] <= 1'b0;
    end
    repeat (3) @(posedge clk);
    for (int lane = 0; lane < LANES; lane++) accept_count[lane] = 0;
    rst_n <= 1'b1;
  endtask

  initial begin
    string path;
    int format_errors_before;
    errors = 0;
    lines_checked = 0;
    jobs_done = 0;
    worst_idle_margin_1k = 1 << 30;
    worst_idle_margin_4k = 1 << 30;
    worst_symbol_margin = 1 << 30;
    symbol_misses = 0;
    symbol_lines = 0;
    faults_expected = 0;
    header_cycles_worst = 0;
    table_cycles_worst = 0;
    abort = 1'b0;
    cycle = 0;
    job_end_cycle = 0;
    if (!$value$plusargs("vectors=%s", path)) path = "build/infl/vectors";
    read_vectors({path, "/jobs.txt"});
    $display("infl: %0d jobs read", jobs.size());
    first_beat_at = new[jobs.size()];
    for (int lane = 0; lane < LANES; lane++) accept_count[lane] = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      disp_infl_job[lane] = '0;
      integ_infl_beat[lane] = '0;
      integ_infl_verdict[lane] = '0;
      ecc_infl_failing_valid[lane] = 1'b0;
      ecc_infl_failing_seg[lane] = '0;
      early_sent[lane] = 0;
    end
    holds = 0;
    rst_n = 1'b0;
    reset_pulse();

    // Every job, dealt to the lanes as they free up, back to back
    next_job = 0;
    lanes_done = 0;
    lanes_start = 1'b1;
    wait (lanes_done == LANES);
    // The last increment is added a cycle after the count has it
    repeat (2) @(posedge clk);

    format_errors_before = int'(infl_csr_format_errors);
    if (format_incr_total != format_errors_before) begin
      fail($sformatf(
           "format error increments add up to %0d, count %0d",
           format_incr_total,
           format_errors_before
           ));
    end
    if (format_errors_before != faults_expected) begin
      fail($sformatf(
           "%0d format errors counted, %0d malformed jobs", format_errors_before, faults_expected));
    end

    // Full-rate reads of the last line of 1 KiB chunks, back to back on lane 0
    begin
      longint unsigned serial_cycles;
      longint unsigned overlap_cycles;
      foreach (jobs[number]) begin
        if (jobs[number].kind == KIND_HOST && jobs[number].chunk_len == 1024 &&
            jobs[number].mode == MODE_FULL_RATE && jobs[number].req_line ==
            jobs[number].first_line + 15 && jobs[number].fault == 0 &&
            jobs[number].fail_seg == NO_FAIL && jobs[number].restart_rounds == 0) begin
          stream_jobs.push_back(number);
        end
      end
      run_stream(0, 1'b0, serial_cycles);
      run_stream(0, 1'b1, overlap_cycles);
      $display(
          "infl: %0d reads of a 1 KB chunk's last line back to back on lane 0: %0d cycles each alone, %0d with next jobs",
          stream_jobs.size(), serial_cycles / stream_jobs.size(),
          overlap_cycles / stream_jobs.size());
      if (stream_jobs.size() == 0 || overlap_cycles >= serial_cycles) begin
        fail("next jobs did not shorten a back-to-back run");
      end
    end

    // Reset in the middle of a job, then a job in the first cycle after reset
    for (int trial = 0; trial < 4; trial++) begin
      int victim;
      int follower;
      victim   = (trial * 37 + 5) % jobs.size();
      follower = (trial * 53 + 11) % jobs.size();
      fork
        run_job(0, victim, 1'b0);
        begin
          repeat (40 + 90 * trial) @(posedge clk);
          abort = 1'b1;
        end
      join_any
      wait fork;
      reset_pulse();
      abort = 1'b0;
      run_job(0, follower, 1'b0);
    end

    $display("infl: %0d jobs, %0d lines checked, %0d format errors counted (%0d malformed jobs)",
             jobs_done, lines_checked, format_errors_before, faults_expected);
    $display(
        "infl: rewinds on lane 0: %0d dropped, %0d whole, %0d header prefix, %0d code lengths, %0d symbols",
        rewinds[0], rewinds[1], rewinds[2], rewinds[3], rewinds[4]);
    for (int kind = 0; kind < 5; kind++) begin
      if (rewinds[kind] == 0) fail($sformatf("no rewind of kind %0d", kind));
    end
    $display(
        "infl: next jobs on lane 0: %0d taken while busy, %0d offered during a correction, %0d resends held while next, %0d rewinds after a swap",
        order_next_taken, order_offer_correcting, order_next_resend, order_rewind_after_swap);
    if (order_next_taken == 0 || order_offer_correcting == 0 || order_next_resend == 0 ||
        order_rewind_after_swap == 0) begin
      fail("an order case of the next job did not occur on lane 0");
    end
    $display("infl: lane 0 held its decode at a failing segment %0d times, %0d early notices",
             holds, early_sent[0]);
    if (holds == 0 || early_sent[0] == 0) fail("no decode held at a failing segment on lane 0");
    $display("infl: worst margin against L+720 (1 KB chunks, full rate): %0d cycles",
             worst_idle_margin_1k);
    $display("infl: worst margin against the 4 KB bound (full rate): %0d cycles",
             worst_idle_margin_4k);
    $display("infl: lines later than 160 + symbols/2 + 23: %0d of %0d, worst margin %0d",
             symbol_misses, symbol_lines, worst_symbol_margin);
    $display(
        "infl: header and tables, worst from first beat %0d cycles, tables after last header symbol %0d cycles",
        header_cycles_worst, table_cycles_worst);
    if (errors == 0) $display("infl: PASS");
    else $display("infl: FAIL (%0d errors)", errors);
    $finish;
  end

endmodule
