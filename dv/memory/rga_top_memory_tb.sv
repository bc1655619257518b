// Memory-side cluster smoke testbench on the reduced build
module rga_top_memory_tb;
  import rga_pkg::*;
  import rga_chan_pkg::*;
  import rga_top_pkg::*;

  localparam rga_cfg_t CFG = CFG_REDUCED;
  localparam int unsigned SUBS = CFG.subchannels;
  localparam int unsigned LATENCY = 40;
  localparam int unsigned FRONT_SHARE = 12;
  localparam int unsigned TARGET_1K = LATENCY + IDLE_BOUND_LZ4_1K - FRONT_SHARE;
  localparam int unsigned TARGET_4K = LATENCY + IDLE_BOUND_LZ4_4K - FRONT_SHARE;
  localparam int unsigned TARGET_DEFL_1K = LATENCY + IDLE_BOUND_DEFL_1K - FRONT_SHARE;
  localparam int unsigned WATCHDOG_CYCLES = 20000;
  localparam int unsigned SLAB_BASE = 512;
  // The allocator starts above the slabs the generator stored
  localparam int unsigned ALLOC_BASE = 2048;
  localparam int unsigned SLAB_LIMIT = 4000;
  localparam int unsigned MAX_JOBS = 1024;
  localparam int unsigned PHASE_IDLE = 0;
  localparam int unsigned PHASE_LOADED = 1;
  localparam int unsigned PHASE_FAULT = 2;
  // Long LZ4-4K chunk stored clean and with one device failed
  localparam int unsigned LONG_4K_CLEAN_PAGE = 42;
  localparam int unsigned LONG_4K_FAULT_PAGE = 43;
  localparam int unsigned PHASE_MIXED = 3;
  localparam int unsigned PHASE_CROWDED = 4;
  // Eviction stripes of the crowded phase go above every stored slab
  localparam int unsigned CROWDED_WRITE_BASE = 3600;

  logic clk;
  logic rst_n;

  // Cluster ports
  rga_csr_pkg::csr_cfg_t csr_cfg;
  latency_t csr_mem_latency;
  logic mem_top_ready;
  logic mem_top_idle;
  logic front_mem_alloc_init;
  logic mem_front_alloc_busy;
  stripe_addr_t mem_csr_free_stripes[SUBS];
  logic mem_csr_capacity_low;
  logic mem_csr_list_error;
  rga_csr_pkg::csr_err_incr_t mem_csr_err;
  rga_csr_pkg::csr_log_event_t mem_csr_log;
  logic front_mem_read_valid;
  logic mem_front_read_ready;
  top_read_req_t front_mem_read;
  logic mem_front_line_valid;
  dec_line_t mem_front_line;
  logic mem_front_fill_valid;
  logic front_mem_fill_ready;
  rga_lzd_pkg::lzd_fill_line_t mem_front_fill;
  logic front_mem_meta_read_valid[SUBS];
  logic mem_front_meta_read_ready[SUBS];
  chan_meta_read_t front_mem_meta_read[SUBS];
  logic mem_front_meta_rsp_valid[SUBS];
  logic front_mem_meta_rsp_ready[SUBS];
  chan_meta_rsp_t mem_front_meta_rsp[SUBS];
  logic front_mem_meta_write_valid[SUBS];
  logic mem_front_meta_write_ready[SUBS];
  stripe_write_t front_mem_meta_write[SUBS];
  logic mem_front_meta_done_valid[SUBS];
  chan_write_done_t mem_front_meta_done[SUBS];
  logic front_mem_free_valid;
  logic mem_front_free_ready;
  slab_free_t front_mem_free;
  logic front_mem_reader_enter;
  epoch_t mem_front_reader_epoch;
  logic front_mem_reader_leave;
  epoch_t front_mem_reader_leave_epoch;
  logic mem_front_retry;
  logic mem_front_poison_valid;
  logic front_mem_poison_ready;
  rga_top_pkg::top_poison_t mem_front_poison;
  logic comp_mem_slab_valid;
  logic mem_comp_slab_ready;
  slab_req_t comp_mem_slab;
  logic mem_comp_grant_valid;
  logic comp_mem_grant_ready;
  slab_grant_t mem_comp_grant;
  logic comp_mem_write_valid[SUBS];
  logic mem_comp_write_ready[SUBS];
  stripe_write_t comp_mem_write[SUBS];
  logic mem_comp_write_done_valid[SUBS];
  chan_write_done_t mem_comp_write_done[SUBS];
  logic stripe_cmd_valid[SUBS];
  logic stripe_cmd_ready[SUBS];
  stripe_cmd_t stripe_cmd[SUBS];
  stripe_data_t stripe_cmd_wdata[SUBS];
  logic stripe_rsp_valid[SUBS];
  stripe_rsp_t stripe_rsp[SUBS];

  rga_top_memory #(
      .CFG(CFG)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .csr_cfg(csr_cfg),
      .csr_mem_latency(csr_mem_latency),
      .mem_top_ready(mem_top_ready),
      .mem_top_idle(mem_top_idle),
      .front_mem_alloc_init(front_mem_alloc_init),
      .mem_front_alloc_busy(mem_front_alloc_busy),
      .mem_csr_free_stripes(mem_csr_free_stripes),
      .mem_csr_capacity_low(mem_csr_capacity_low),
      .mem_csr_list_error(mem_csr_list_error),
      .mem_csr_err(mem_csr_err),
      .mem_csr_log(mem_csr_log),
      .front_mem_read_valid(front_mem_read_valid),
      .mem_front_read_ready(mem_front_read_ready),
      .front_mem_read(front_mem_read),
      .mem_front_line_valid(mem_front_line_valid),
      .mem_front_line(mem_front_line),
      .mem_front_fill_valid(mem_front_fill_valid),
      .front_mem_fill_ready(front_mem_fill_ready),
      .mem_front_fill(mem_front_fill),
      .front_mem_meta_read_valid(front_mem_meta_read_valid),
      .mem_front_meta_read_ready(mem_front_meta_read_ready),
      .front_mem_meta_read(front_mem_meta_read),
      .mem_front_meta_rsp_valid(mem_front_meta_rsp_valid),
      .front_mem_meta_rsp_ready(front_mem_meta_rsp_ready),
      .mem_front_meta_rsp(mem_front_meta_rsp),
      .front_mem_meta_write_valid(front_mem_meta_write_valid),
      .mem_front_meta_write_ready(mem_front_meta_write_ready),
      .front_mem_meta_write(front_mem_meta_write),
      .mem_front_meta_done_valid(mem_front_meta_done_valid),
      .mem_front_meta_done(mem_front_meta_done),
      .front_mem_free_valid(front_mem_free_valid),
      .mem_front_free_ready(mem_front_free_ready),
      .front_mem_free(front_mem_free),
      .front_mem_reader_enter(front_mem_reader_enter),
      .mem_front_reader_epoch(mem_front_reader_epoch),
      .front_mem_reader_leave(front_mem_reader_leave),
      .front_mem_reader_leave_epoch(front_mem_reader_leave_epoch),
      .mem_front_retry(mem_front_retry),
      .mem_front_poison_valid(mem_front_poison_valid),
      .front_mem_poison_ready(front_mem_poison_ready),
      .mem_front_poison(mem_front_poison),
      .comp_mem_slab_valid(comp_mem_slab_valid),
      .mem_comp_slab_ready(mem_comp_slab_ready),
      .comp_mem_slab(comp_mem_slab),
      .mem_comp_grant_valid(mem_comp_grant_valid),
      .comp_mem_grant_ready(comp_mem_grant_ready),
      .mem_comp_grant(mem_comp_grant),
      .comp_mem_write_valid(comp_mem_write_valid),
      .mem_comp_write_ready(mem_comp_write_ready),
      .comp_mem_write(comp_mem_write),
      .mem_comp_write_done_valid(mem_comp_write_done_valid),
      .mem_comp_write_done(mem_comp_write_done),
      .stripe_cmd_valid(stripe_cmd_valid),
      .stripe_cmd_ready(stripe_cmd_ready),
      .stripe_cmd(stripe_cmd),
      .stripe_cmd_wdata(stripe_cmd_wdata),
      .stripe_rsp_valid(stripe_rsp_valid),
      .stripe_rsp(stripe_rsp),
      .front_mem_rsdec_valid(rival_rsdec_valid),
      .mem_front_rsdec_ready(rsdec_rival_ready),
      .front_mem_rsdec_request(rival_rsdec_request),
      .mem_front_rsdec_valid(rsdec_rival_valid),
      .mem_front_rsdec_result(rsdec_rival_result)
  );

  // The map-table port of the shared decoder carries a rival load, except
  // while the single-device latency bound is checked
  logic rival_rsdec_valid;
  logic rsdec_rival_ready;
  rga_integ_pkg::rs_request_t rival_rsdec_request;
  logic rsdec_rival_valid;
  rga_integ_pkg::rs_result_t rsdec_rival_result;
  bit rival_enable;
  int unsigned rival_sent;
  int unsigned rival_received;

  tb_rsdec_rival rival (
      .clk(clk),
      .rst_n(rst_n),
      .enable(rival_enable),
      .rival_rsdec_valid(rival_rsdec_valid),
      .rsdec_rival_ready(rsdec_rival_ready),
      .rival_rsdec_request(rival_rsdec_request),
      .rsdec_rival_valid(rsdec_rival_valid),
      .rsdec_rival_result(rsdec_rival_result),
      .rival_sent(rival_sent),
      .rival_received(rival_received)
  );

  for (genvar sub = 0; sub < SUBS; sub++) begin : g_ddr
    rga_ddr5_model #(
        .LATENCY(LATENCY),
        .BANKS(16),
        .CONFLICT_PENALTY(6),
        .BANK_BUSY(1),
        .JITTER(0),
        .READY_PERCENT(100),
        .SUB(sub),
        .SEED(11 + sub)
    ) model (
        .clk(clk),
        .rst_n(rst_n),
        .stripe_cmd_valid(stripe_cmd_valid[sub]),
        .stripe_cmd_ready(stripe_cmd_ready[sub]),
        .stripe_cmd(stripe_cmd[sub]),
        .stripe_cmd_wdata(stripe_cmd_wdata[sub]),
        .stripe_rsp_valid(stripe_rsp_valid[sub]),
        .stripe_rsp(stripe_rsp[sub])
    );
  end

  // Cases from the generator
  typedef struct {
    int unsigned phase;
    bit fill;
    int unsigned sub;
    rga_mode_e mode;
    stripe_addr_t stripe;
    int unsigned count;
    int unsigned first_offset;
    int unsigned chunk_len;
    int unsigned seg_log2;
    int unsigned req_line;
    int unsigned first_line;
    int unsigned size;
    int unsigned page;
    logic [63:0] bad_lines;
    int unsigned crc_failures;
    stripe_addr_t slab_start;
    int unsigned slab_class;
    stripe_addr_t ecc_base;
    logic [63:0] ecc_reads;
  } job_case_t;

  job_case_t jobs[MAX_JOBS];
  int unsigned job_total;
  int unsigned job_slot[MAX_JOBS];
  line_data_t page_lines[int unsigned];

  // Scoreboard
  int host_owner[256];
  int fill_owner[256];
  logic [63:0] fill_seen[256];
  int unsigned fill_left[256];
  longint accept_cycle[256];
  int unsigned host_out;
  int unsigned fill_out;
  int unsigned queued_reads;
  longint cycle;
  longint last_progress;
  int unsigned errors;
  int unsigned checks;
  int unsigned lines_host;
  int unsigned lines_fill;
  int unsigned crc_seen;
  int unsigned logs_seen;
  int unsigned crc_expected;

  // ECC stripes: every one the generator stored, the reads expected from the
  // failing segments of the jobs sent, and the reads seen at the DDR5 models
  bit ecc_stripe[longint];
  int unsigned ecc_expected[longint];
  int unsigned ecc_seen[longint];
  int unsigned ecc_reads_seen;
  int unsigned fetches_seen;
  int unsigned fetches_expected;
  int unsigned ecc_reads_all;
  longint stripe_cmd_first;
  longint last_accept;
  bit measure_first_cmd;
  int unsigned fill_ready_percent;
  bit in_reset;

  // Latency by mode, idle phase
  longint latency_4k_max;
  longint latency_1k_max;
  longint fault_1k_max;
  longint fault_4k_max;
  longint long_4k_clean;
  longint long_4k_fault;
  bit fault_pairs;
  longint pair_max;
  longint fault_raw_max;
  longint fault_defl_max;
  // Deflate-4K: a clean read of a line, then faulted reads of the same line
  longint defl_4k_clean[int unsigned];
  longint fault_defl_4k_max;
  longint fault_defl_4k_added;
  // Deflate resends: first resent stripe into integrity, and first resent
  // beat offered to its lane, each to that beat being taken
  localparam int unsigned DEFLATE_SLOTS = CFG.deflate_decoders * CFG.deflate_lanes;
  longint resend_start_cycle[SUBS];
  longint restart_offer_cycle[DEFLATE_SLOTS];
  longint deflate_resend_max;
  longint deflate_rewind_max;
  int unsigned deflate_resends;
  int unsigned corrected_seen;
  int unsigned uncorrectable_seen;
  int unsigned retries_seen;
  bit measure_loaded;
  longint loaded_max[rga_mode_e];
  longint mixed_max[rga_mode_e];
  longint crowded_max[rga_mode_e];
  int unsigned crowded_reads[rga_mode_e];
  bit crowded_writes;
  int unsigned crowded_written;
  // LZ4 decoder cycles of the crowded phase: with no job, with a job and
  // no beat offered, and decoding
  longint crowded_free;
  longint crowded_starved;
  longint crowded_busy;
  longint latency_raw_max;
  longint first_cmd_max;
  longint latency_4k_line_max[64];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycle - last_progress > longint'(WATCHDOG_CYCLES)) begin
      $display("ERROR watchdog expired at cycle %0d (host %0d, fill %0d outstanding)", cycle,
               host_out, fill_out);
      $display("FAIL rga_top_memory_tb");
      $finish;
    end
  end

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  // Host lines
  always @(posedge clk) begin
    if (rst_n && mem_front_line_valid) begin
      int index;
      last_progress <= cycle;
      lines_host++;
      index = host_owner[mem_front_line.tag];
      if (index < 0) begin
        fail($sformatf("host line for tag %0d with no job", mem_front_line.tag));
      end else begin
        job_case_t job;
        bit bad;
        job = jobs[index];
        bad = job.bad_lines[job.req_line];
        checks++;
        if (int'(mem_front_line.line) != int'(job.req_line)) begin
          fail($sformatf("job %0d: line %0d, expected %0d", index, mem_front_line.line, job.req_line
               ));
        end else if (mem_front_line.error != bad) begin
          fail($sformatf(
               "job %0d page %0d line %0d: error %0b, expected %0b",
               index,
               job.page,
               job.req_line,
               mem_front_line.error,
               bad
               ));
        end else if (!bad && (mem_front_line.data != page_lines[job.page*64+job.req_line])) begin
          fail($sformatf("job %0d page %0d line %0d: data differs", index, job.page, job.req_line));
        end else if (bad && (mem_front_line.data != '0)) begin
          fail($sformatf("job %0d: error line with data", index));
        end
        if ((job.phase == PHASE_FAULT) && !bad && !fault_pairs) begin
          longint latency;
          latency = cycle - accept_cycle[mem_front_line.tag];
          if (fault_trace) begin
            $display("trace %0d: job %0d page %0d line %0d mode %0d, %0d cycles from %0d", cycle,
                     index, job.page, job.req_line, job.mode, latency,
                     accept_cycle[mem_front_line.tag]);
          end
          if (job.mode == MODE_LZ4_4K && latency > fault_4k_max) fault_4k_max = latency;
          if (job.page == LONG_4K_CLEAN_PAGE) long_4k_clean = latency;
          if (job.page == LONG_4K_FAULT_PAGE) long_4k_fault = latency;
          if (job.mode == MODE_LZ4_1K && latency > fault_1k_max) fault_1k_max = latency;
          if (job.mode == MODE_RAW && latency > fault_raw_max) fault_raw_max = latency;
          if (job.mode == MODE_DEFL_1K && latency > fault_defl_max) fault_defl_max = latency;
          if (job.mode == MODE_DEFL_4K && job.crc_failures == 0) begin
            defl_4k_clean[job.req_line] = latency;
          end else if (job.mode == MODE_DEFL_4K && defl_4k_clean.exists(job.req_line)) begin
            $display("  Deflate-4K page %0d line %0d: %0d cycles, %0d over the clean read",
                     job.page, job.req_line, latency, latency - defl_4k_clean[job.req_line]);
            if (latency - defl_4k_clean[job.req_line] > fault_defl_4k_added) begin
              fault_defl_4k_added = latency - defl_4k_clean[job.req_line];
              fault_defl_4k_max   = latency;
            end
          end else if (job.mode == MODE_DEFL_4K) begin
            fail($sformatf(
                 "job %0d: Deflate-4K fault with no clean read of line %0d", index, job.req_line));
          end
        end
        if ((job.phase == PHASE_FAULT) && !bad && fault_pairs) begin
          if (cycle - accept_cycle[mem_front_line.tag] > pair_max) begin
            pair_max = cycle - accept_cycle[mem_front_line.tag];
          end
        end
        if (job.phase == PHASE_IDLE) begin
          longint latency;
          latency = cycle - accept_cycle[mem_front_line.tag];
          case (job.mode)
            MODE_LZ4_4K: begin
              if (latency > latency_4k_max) latency_4k_max = latency;
              if (latency > latency_4k_line_max[job.req_line]) begin
                latency_4k_line_max[job.req_line] = latency;
              end
            end
            MODE_LZ4_1K: if (latency > latency_1k_max) latency_1k_max = latency;
            default: if (latency > latency_raw_max) latency_raw_max = latency;
          endcase
        end
        if (job.phase == PHASE_MIXED) begin
          longint latency;
          latency = cycle - accept_cycle[mem_front_line.tag];
          if (!mixed_max.exists(job.mode) || (latency > mixed_max[job.mode])) begin
            mixed_max[job.mode] = latency;
          end
        end
        if (job.phase == PHASE_CROWDED) begin
          longint latency;
          latency = cycle - accept_cycle[mem_front_line.tag];
          if (!crowded_max.exists(job.mode) || (latency > crowded_max[job.mode])) begin
            crowded_max[job.mode] = latency;
          end
          if (!crowded_reads.exists(job.mode)) crowded_reads[job.mode] = 0;
          crowded_reads[job.mode]++;
        end
        if (measure_loaded && (job.crc_failures == 0)) begin
          longint latency;
          latency = cycle - accept_cycle[mem_front_line.tag];
          if (!loaded_max.exists(job.mode) || (latency > loaded_max[job.mode])) begin
            loaded_max[job.mode] = latency;
          end
        end
        host_owner[mem_front_line.tag] = -1;
        host_out--;
      end
    end
  end

  // Fill lines
  always @(posedge clk) begin
    if (rst_n && mem_front_fill_valid && front_mem_fill_ready) begin
      int index;
      last_progress <= cycle;
      lines_fill++;
      index = fill_owner[mem_front_fill.frame];
      if (index < 0) begin
        fail($sformatf("fill line for frame %0d with no job", mem_front_fill.frame));
      end else begin
        job_case_t job;
        int line;
        bit bad;
        job  = jobs[index];
        line = int'(mem_front_fill.line);
        bad  = job.bad_lines[line];
        checks++;
        if ((line < int'(job.first_line)) || (line >= int'(job.first_line + job.size / 64))) begin
          fail($sformatf("job %0d: fill line %0d outside the chunk", index, line));
        end else if (fill_seen[mem_front_fill.frame][line]) begin
          fail($sformatf("job %0d: fill line %0d twice", index, line));
        end else if (mem_front_fill.error != bad) begin
          fail($sformatf(
               "job %0d page %0d fill line %0d: error %0b, expected %0b",
               index,
               job.page,
               line,
               mem_front_fill.error,
               bad
               ));
        end else if (!bad && (mem_front_fill.data != page_lines[job.page*64+line])) begin
          fail($sformatf("job %0d page %0d fill line %0d: data differs", index, job.page, line));
        end
        fill_seen[mem_front_fill.frame][line] = 1'b1;
        fill_left[mem_front_fill.frame]--;
        if (fill_left[mem_front_fill.frame] == 0) begin
          fill_owner[mem_front_fill.frame] = -1;
          fill_out--;
        end
      end
    end
  end

  // Error reports and the first stripe command of an idle job
  always @(posedge clk) begin
    if (rst_n) begin
      rga_csr_pkg::csr_err_incr_t others;
      crc_seen += int'(mem_csr_err.crc);
      fetches_seen += int'(mem_csr_err.ecc_fetch);
      logs_seen += int'(mem_csr_log.valid && (mem_csr_log.kind == 4'd1));
      corrected_seen += int'(mem_csr_err.corrected);
      uncorrectable_seen += int'(mem_csr_err.uncorrectable);
      retries_seen += int'(mem_csr_err.retry);
      others = mem_csr_err;
      others.crc = '0;
      others.ecc_fetch = '0;
      others.corrected = '0;
      others.uncorrectable = '0;
      others.retry = '0;
      if (others != '0) fail("error count other than CRC, ECC fetch and correction");
      // CRC failures name no device, corrections and uncorrectable segments may
      if (mem_csr_log.valid && (!(mem_csr_log.kind inside {4'd1, 4'd2, 4'd3}) ||
                                ((mem_csr_log.kind == 4'd1) && (mem_csr_log.device != 4'd15)) ||
                                ((mem_csr_log.device > 4'd9) && (mem_csr_log.device != 4'd15)) ||
                                !(mem_csr_log.source inside {JOB_HOST_READ, JOB_FILL}))) begin
        fail($sformatf("log entry %p", mem_csr_log));
      end
      for (int sub = 0; sub < SUBS; sub++) begin
        if (measure_first_cmd && stripe_cmd_valid[sub] && stripe_cmd_ready[sub] &&
            (stripe_cmd[sub].op == STRIPE_READ)) begin
          stripe_cmd_first  = cycle;
          measure_first_cmd = 1'b0;
        end
        if (stripe_cmd_valid[sub] && stripe_cmd_ready[sub] &&
            (stripe_cmd[sub].op == STRIPE_READ) &&
            ecc_stripe.exists(
                stripe_key(sub, stripe_cmd[sub].addr)
            )) begin
          longint key;
          key = stripe_key(sub, stripe_cmd[sub].addr);
          if (!ecc_seen.exists(key)) ecc_seen[key] = 0;
          ecc_seen[key]++;
          ecc_reads_seen++;
          ecc_reads_all++;
        end
      end
    end
  end

  // Error-path trace for +fault_trace: when a failing
  // segment is taken, the correction starts, and the resend's first and last
  // stripes leave
  bit fault_trace;
  initial fault_trace = $test$plusargs("fault_trace");

  for (genvar sub = 0; sub < SUBS; sub++) begin : g_fault_trace
    always @(posedge clk) begin
      if (rst_n && fault_trace) begin
        if (dut.g_sub[sub].slice.ecc.integ_ecc_fetch_valid && dut.g_sub[sub].slice.ecc.ecc_integ_fetch_ready) begin
          $display("trace %0d: sub %0d segment %0d fails", cycle, sub,
                   dut.g_sub[sub].slice.ecc.integ_ecc_fetch.seg);
        end
        if (dut.g_sub[sub].slice.ecc.integ_ecc_status_valid && dut.g_sub[sub].slice.ecc.ecc_integ_status_ready) begin
          $display("trace %0d: sub %0d status error %0b resend %0b", cycle, sub,
                   dut.g_sub[sub].slice.ecc.integ_ecc_status.error,
                   dut.g_sub[sub].slice.ecc.integ_ecc_status.pass.resend);
        end
        if (dut.g_sub[sub].slice.ecc.ecc_chan_req_valid && dut.g_sub[sub].slice.ecc.chan_ecc_req_ready) begin
          $display("trace %0d: sub %0d request codewords %0d to %0d data %0b ecc %0b", cycle, sub,
                   dut.g_sub[sub].slice.ecc.ecc_chan_req.codeword_first,
                   dut.g_sub[sub].slice.ecc.ecc_chan_req.codeword_last,
                   dut.g_sub[sub].slice.ecc.ecc_chan_req.fetch_data,
                   dut.g_sub[sub].slice.ecc.ecc_chan_req.fetch_ecc);
        end
        if (dut.g_sub[sub].slice.ecc.request_done) begin
          $display("trace %0d: sub %0d request back", cycle, sub);
        end
        if (dut.g_sub[sub].slice.ecc.ecc_fix_req_valid && dut.g_sub[sub].slice.ecc.fix_ecc_req_ready) begin
          $display("trace %0d: sub %0d correction of %0d codewords, preview %0b", cycle, sub,
                   dut.g_sub[sub].slice.ecc.ecc_fix_req.codewords,
                   dut.g_sub[sub].slice.ecc.ecc_fix_req.preview);
        end
        if (dut.g_sub[sub].slice.ecc.ecc_fix_codeword_valid && dut.g_sub[sub].slice.ecc.fix_ecc_codeword_ready &&
          dut.g_sub[sub].slice.fix.load_index_q == '0) begin
          $display("trace %0d: sub %0d first codeword to the decoder", cycle, sub);
        end
        if (dut.g_sub[sub].slice.ecc.fix_ecc_beat_valid && dut.g_sub[sub].slice.ecc.ecc_fix_beat_ready &&
          dut.g_sub[sub].slice.ecc.fix_ecc_beat.last) begin
          $display("trace %0d: sub %0d last result beat, preview %0b kept %0b", cycle, sub,
                   dut.g_sub[sub].slice.ecc.fix_ecc_beat.preview,
                   dut.g_sub[sub].slice.ecc.fix_ecc_beat.kept);
        end
        if (dut.g_sub[sub].slice.integ_beat_valid && dut.g_sub[sub].slice.integ_beat.restart) begin
          $display("trace %0d: sub %0d integrity restart beat offered, ready %0b", cycle, sub,
                   dut.g_sub[sub].slice.integ_beat_ready);
        end
        if (dut.g_sub[sub].slice.link_beat_valid && dut.g_sub[sub].slice.link_beat_ready &&
          dut.g_sub[sub].slice.src_pass.resend) begin
          $display("trace %0d: sub %0d resend stripe into integrity", cycle, sub);
        end
        if (dut.g_sub[sub].slice.resend_valid && dut.g_sub[sub].slice.resend_ready &&
          (dut.g_sub[sub].slice.resend_beat.first || dut.g_sub[sub].slice.resend_beat.last)) begin
          $display("trace %0d: sub %0d resend %s stripe", cycle, sub,
                   dut.g_sub[sub].slice.resend_beat.first ? "first" : "last");
        end
      end
    end
  end

  for (genvar slot = 0; slot < 2; slot++) begin : g_lzd_trace
    always @(posedge clk) begin
      if (rst_n && fault_trace) begin
        if (dut.g_lzd[slot].lzd.restart_request && dut.g_lzd[slot].lzd.restart.state_rs == 0) begin
          $display("trace %0d: decoder %0d restart offered", cycle, slot);
        end
        if (dut.g_lzd[slot].lzd.restart.state_rs == 3) begin
          $display("trace %0d: decoder %0d restart loads", cycle, slot);
        end
        if (dut.xbar_lzd_verdict_valid[slot]) begin
          $display("trace %0d: decoder %0d verdict segment %0d pass %0b correcting %0b", cycle,
                   slot, dut.xbar_lzd_verdict[slot].seg, dut.xbar_lzd_verdict[slot].pass,
                   dut.xbar_lzd_verdict[slot].correcting);
        end
      end
    end
  end

  // Deflate resends. Deflate jobs run one at a time per lane, so the first
  // restart beat at a lane belongs to the latest resend of the subchannels.
  for (genvar sub = 0; sub < SUBS; sub++) begin : g_resend
    always @(posedge clk) begin
      if (rst_n && dut.g_sub[sub].slice.resend_valid && dut.g_sub[sub].slice.resend_ready &&
          dut.g_sub[sub].slice.resend_beat.first) begin
        resend_start_cycle[sub] <= cycle;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int slot = 0; slot < int'(DEFLATE_SLOTS); slot++) begin
        if (dut.xbar_infl_beat_valid[slot] && dut.xbar_infl_beat[slot].restart) begin
          if (restart_offer_cycle[slot] < 0) restart_offer_cycle[slot] = cycle;
          if (dut.infl_xbar_beat_ready[slot]) begin
            longint start;
            start = resend_start_cycle[0];
            for (int sub = 1; sub < SUBS; sub++) begin
              if (resend_start_cycle[sub] > start) start = resend_start_cycle[sub];
            end
            deflate_resends++;
            if (cycle - start > deflate_resend_max) deflate_resend_max = cycle - start;
            if (cycle - restart_offer_cycle[slot] > deflate_rewind_max) begin
              deflate_rewind_max = cycle - restart_offer_cycle[slot];
            end
            restart_offer_cycle[slot] = -1;
          end
        end
      end
    end
  end

  // Stage times of idle jobs, printed with +trace
  longint first_rsp;
  longint first_lzd_beat;
  longint first_raw_beat;
  bit trace;

  always @(posedge clk) begin
    if (rst_n && crowded_writes) begin
      for (int slot = 0; slot < CFG.lz4_decoders; slot++) begin
        if (!dut.jobs_lzd_open[slot]) crowded_free++;
        else if (!dut.xbar_lzd_beat_valid[slot]) crowded_starved++;
        else crowded_busy++;
      end
    end
  end

  // Reads the dispatcher gave to an LZ4 decoder that still had a job open
  localparam int unsigned LZ4_INDEX_WIDTH = $clog2(CFG.lz4_decoders);

  always @(posedge clk) begin
    if (rst_n && dut.disp_xbar_lz4_valid &&
        dut.jobs_lzd_open[LZ4_INDEX_WIDTH'(dut.disp_xbar_lz4.decoder)]) begin
      queued_reads++;
    end
  end

  always @(posedge clk) begin
    if (rst_n && trace) begin
      for (int sub = 0; sub < SUBS; sub++) begin
        if (stripe_rsp_valid[sub] && (first_rsp < last_accept)) first_rsp = cycle;
      end
      for (int slot = 0; slot < CFG.lz4_decoders; slot++) begin
        if (dut.xbar_lzd_beat_valid[slot] && dut.lzd_xbar_beat_ready[slot] &&
            (first_lzd_beat < last_accept)) begin
          first_lzd_beat = cycle;
        end
      end
      if (mem_front_line_valid) begin
        $display("trace line %0d: accept %0d cmd +%0d rsp +%0d lzd +%0d line +%0d",
                 mem_front_line.line, last_accept, stripe_cmd_first - last_accept,
                 first_rsp - last_accept, first_lzd_beat - last_accept, cycle - last_accept);
      end
    end
  end

  // Nothing is taken or offered while the cluster is in reset. The first
  // edge is skipped because the reset held from time zero only takes effect
  // at that edge.
  always @(posedge clk) begin
    if (!rst_n && (cycle != 0)) begin
      if (mem_front_read_ready) fail("job port ready in reset");
      if (mem_front_line_valid || mem_front_fill_valid) fail("line offered in reset");
      for (int sub = 0; sub < SUBS; sub++) begin
        if (stripe_cmd_valid[sub]) fail("stripe command in reset");
      end
    end
  end

  // Fill backpressure
  always @(negedge clk) begin
    front_mem_fill_ready <= ($urandom_range(99) < fill_ready_percent);
  end

  function automatic longint stripe_key(int unsigned sub, stripe_addr_t addr);
    return (longint'(sub) << 32) | longint'(addr);
  endfunction

  // Reads expected and seen must agree stripe by stripe
  function automatic int unsigned ecc_compare(string where);
    int unsigned wrong;
    wrong = 0;
    foreach (ecc_expected[key]) begin
      int unsigned seen;
      seen = ecc_seen.exists(key) ? ecc_seen[key] : 0;
      if (seen != ecc_expected[key]) begin
        wrong++;
        fail($sformatf(
             "%s: ECC stripe %0d of subchannel %0d read %0d times, expected %0d",
             where,
             key[31:0],
             key >> 32,
             seen,
             ecc_expected[key]
             ));
      end
    end
    foreach (ecc_seen[key]) begin
      if (!ecc_expected.exists(key) && (ecc_seen[key] != 0)) begin
        wrong++;
        fail($sformatf(
             "%s: ECC stripe %0d of subchannel %0d read %0d times without a failure",
             where,
             key[31:0],
             key >> 32,
             ecc_seen[key]
             ));
      end
    end
    return wrong;
  endfunction

  function automatic void ecc_clear();
    ecc_expected.delete();
    ecc_seen.delete();
    ecc_reads_seen = 0;
    fetches_seen = 0;
    fetches_expected = 0;
  endfunction

  // The cluster is idle once the error path has drained too
  // Poison requests. The front end takes one only in about one cycle in
  // four, so a request waits at the port as it would behind the hazard
  // table. Every LZ4 job that keeps a failing segment after its retry must
  // raise exactly one, and no other job any.
  rga_top_pkg::top_poison_t poison_log[$];
  int unsigned poison_expected;

  always @(negedge clk) begin
    front_mem_poison_ready <= ($urandom_range(3) == 0);
  end

  always @(posedge clk) begin
    if (rst_n && mem_front_poison_valid && front_mem_poison_ready) begin
      poison_log.push_back(mem_front_poison);
    end
  end

  function automatic bit poison_due(job_case_t job);
    return job.bad_lines != '0;
  endfunction

  // The requests since first, against the one job sent alone
  function automatic int unsigned poison_compare(int index, int unsigned first);
    job_case_t job;
    rga_top_pkg::top_poison_t request;
    int unsigned wrong;
    job   = jobs[index];
    wrong = 0;
    if (poison_log.size() - first != (poison_due(job) ? 1 : 0)) begin
      fail($sformatf(
           "job %0d: %0d poison requests, expected %0d",
           index,
           poison_log.size() - first,
           poison_due(
               job
           ) ? 1 : 0
           ));
      return 1;
    end
    if (!poison_due(job)) return 0;
    request = poison_log[first];
    if (int'(request.sub) != int'(job.sub)) wrong++;
    if (request.start_stripe != job.slab_start) wrong++;
    if ((request.kind == rga_lzd_pkg::LZD_FILL) != job.fill) wrong++;
    if (job.fill ? (int'(request.frame) != int'(job_slot[index])) :
        (int'(request.tag) != int'(job_slot[index]))) begin
      wrong++;
    end
    if (wrong != 0) begin
      fail($sformatf(
           "job %0d: poison request sub %0d start %0d kind %0d tag %0d frame %0d, expected sub %0d start %0d slot %0d",
           index,
           request.sub,
           request.start_stripe,
           request.kind,
           request.tag,
           request.frame,
           job.sub,
           job.slab_start,
           job_slot[index]
           ));
    end
    return wrong;
  endfunction

  task automatic wait_idle();
    int unsigned quiet;
    quiet = 0;
    while (quiet < 4) begin
      @(posedge clk);
      quiet = mem_top_idle ? quiet + 1 : 0;
    end
  endtask

  // Case files
  task automatic load_cases(string dir);
    int fd;
    int code;
    string tag;
    int unsigned sub;
    int unsigned addr;
    int unsigned count;
    int unsigned byte_index;
    int unsigned pattern;
    int unsigned page;
    int unsigned line;
    stripe_data_t data;
    line_data_t line_data;
    fd = $fopen({dir, "/stripes.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/stripes.txt", dir);
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%s", tag);
      if (code != 1) break;
      if (tag == "S") begin
        code = $fscanf(fd, "%h %h %h", sub, addr, data);
        if (sub == 0) g_ddr[0].model.backdoor_write(addr, data);
        else g_ddr[1].model.backdoor_write(addr, data);
      end else if (tag == "E") begin
        code = $fscanf(fd, "%h %h %h", sub, addr, count);
        if (sub == 0) g_ddr[0].model.add_ecc_region(addr, longint'(count));
        else g_ddr[1].model.add_ecc_region(addr, longint'(count));
        for (int stripe = 0; stripe < int'(count); stripe++) begin
          ecc_stripe[stripe_key(sub, addr+stripe_addr_t'(stripe))] = 1'b1;
        end
      end else if (tag == "C") begin
        code = $fscanf(fd, "%h %h %h %h", sub, addr, byte_index, pattern);
        if (sub == 0) g_ddr[0].model.corrupt_symbol(addr, byte_index, 8'(pattern), 1'b1);
        else g_ddr[1].model.corrupt_symbol(addr, byte_index, 8'(pattern), 1'b1);
      end
    end
    $fclose(fd);
    fd = $fopen({dir, "/pages.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/pages.txt", dir);
    while ($fscanf(
        fd, "%s %h %h %h", tag, page, line, line_data
    ) == 4) begin
      page_lines[page*64+line] = line_data;
    end
    $fclose(fd);
    fd = $fopen({dir, "/jobs.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/jobs.txt", dir);
    job_total = 0;
    while (job_total < MAX_JOBS) begin
      job_case_t   job;
      int unsigned kind;
      int unsigned mode;
      code = $fscanf(
          fd,
          "%s %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
          tag,
          job.phase,
          kind,
          job.sub,
          mode,
          job.stripe,
          job.count,
          job.first_offset,
          job.chunk_len,
          job.seg_log2,
          job.req_line,
          job.first_line,
          job.size,
          job.page,
          job.bad_lines,
          job.crc_failures,
          job.slab_start,
          job.slab_class,
          job.ecc_base,
          job.ecc_reads
      );
      if (code != 20) break;
      job.fill = (kind != 0);
      job.mode = rga_mode_e'(mode);
      jobs[job_total] = job;
      job_total++;
    end
    $fclose(fd);
  endtask

  // One job onto the read port; host reads use their tag, fills their frame
  task automatic send_job(int index, bit now = 1'b0);
    job_case_t job;
    top_read_req_t request;
    int unsigned slot;
    job  = jobs[index];
    slot = 0;
    if (job.fill) begin
      while (fill_owner[slot] >= 0) slot++;
    end else begin
      while (host_owner[slot] >= 0) slot++;
    end
    request = '0;
    request.disp.job.kind = job.fill ? JOB_FILL : JOB_HOST_READ;
    request.disp.job.tag = read_tag_t'(slot);
    request.disp.job.first_stripe = job.stripe;
    request.disp.job.stripe_count = 7'(job.count);
    request.disp.job.first_offset = 7'(job.first_offset);
    request.disp.job.chunk_len = chunk_len_t'(job.chunk_len);
    request.disp.job.seg_log2 = 2'(job.seg_log2);
    request.disp.sub = sub_t'(job.sub);
    request.disp.mode = job.mode;
    request.disp.accept_time = deadline_t'(cycle);
    request.decode.tag = read_tag_t'(slot);
    request.decode.kind = job.fill ? rga_lzd_pkg::LZD_FILL : rga_lzd_pkg::LZD_HOST_READ;
    request.decode.first_line = line_t'(job.first_line);
    request.decode.req_line = line_t'(job.req_line);
    request.decode.chunk_len = chunk_len_t'(job.size);
    request.decode.frame = frame_t'(slot);
    request.slab.start_stripe = job.slab_start;
    request.slab.slab_class = slab_class_t'(job.slab_class);
    job_slot[index] = slot;
    if (!now) @(negedge clk);
    front_mem_read_valid = 1'b1;
    front_mem_read = request;
    do begin
      @(posedge clk);
    end while (!mem_front_read_ready);
    last_progress = cycle;
    if (job.fill) begin
      fill_owner[slot] = index;
      fill_seen[slot]  = '0;
      fill_left[slot]  = job.size / 64;
      fill_out++;
    end else begin
      host_owner[slot] = index;
      accept_cycle[slot] = cycle;
      last_accept = cycle;
      host_out++;
    end
    if (!in_reset) crc_expected += job.crc_failures;
    if (!in_reset) poison_expected += poison_due(job) ? 1 : 0;
    fetches_expected += job.crc_failures;
    for (int stripe = 0; stripe < 16; stripe++) begin
      int unsigned reads;
      longint key;
      reads = int'(job.ecc_reads[4*stripe+:4]);
      key   = stripe_key(job.sub, job.ecc_base + stripe_addr_t'(stripe));
      if (reads == 0) continue;
      if (!ecc_expected.exists(key)) ecc_expected[key] = 0;
      ecc_expected[key] += reads;
    end
    @(negedge clk);
    front_mem_read_valid = 1'b0;
  endtask

  task automatic wait_drained();
    while ((host_out != 0) || (fill_out != 0)) @(posedge clk);
  endtask

  task automatic clear_scoreboard();
    for (int slot = 0; slot < 256; slot++) begin
      host_owner[slot] = -1;
      fill_owner[slot] = -1;
    end
    host_out = 0;
    fill_out = 0;
  endtask

  // The reset ends at a falling edge, where the caller can offer a job
  task automatic apply_reset(int unsigned cycles);
    in_reset = 1'b1;
    @(negedge clk);
    rst_n = 1'b0;
    front_mem_read_valid = 1'b0;
    repeat (cycles) @(negedge clk);
    clear_scoreboard();
    ecc_clear();
    rst_n = 1'b1;
  endtask

  task automatic idle_inputs();
    front_mem_read_valid = 1'b0;
    front_mem_read = '0;
    front_mem_alloc_init = 1'b0;
    front_mem_free_valid = 1'b0;
    front_mem_free = '0;
    front_mem_reader_enter = 1'b0;
    front_mem_reader_leave = 1'b0;
    front_mem_reader_leave_epoch = '0;
    comp_mem_slab_valid = 1'b0;
    comp_mem_slab = '0;
    comp_mem_grant_ready = 1'b0;
    for (int sub = 0; sub < SUBS; sub++) begin
      front_mem_meta_read_valid[sub] = 1'b0;
      front_mem_meta_read[sub] = '0;
      front_mem_meta_rsp_ready[sub] = 1'b0;
      front_mem_meta_write_valid[sub] = 1'b0;
      front_mem_meta_write[sub] = '0;
      comp_mem_write_valid[sub] = 1'b0;
      comp_mem_write[sub] = '0;
    end
  endtask

  // Write completions and retry hints
  int unsigned evict_done;
  int unsigned evict_last;
  int unsigned meta_done;
  int unsigned retries;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int sub = 0; sub < SUBS; sub++) begin
        if (mem_comp_write_done_valid[sub]) begin
          evict_done++;
          evict_last += int'(mem_comp_write_done[sub].last);
          if (mem_comp_write_done[sub].kind != JOB_EVICT_WRITE) fail("eviction done of other kind");
        end
        if (mem_front_meta_done_valid[sub]) begin
          meta_done++;
          if (mem_front_meta_done[sub].kind != JOB_MAP_WRITE) fail("map done of other kind");
        end
      end
      retries += int'(mem_front_retry);
    end
  end

  // Eviction stripes offered in one cycle of four on average, to a random
  // subchannel, while crowded_writes is set
  task automatic crowded_writer();
    int unsigned sub;
    crowded_written = 0;
    while (crowded_writes) begin
      @(negedge clk);
      if ($urandom_range(3) != 0) continue;
      sub = $urandom_range(SUBS - 1);
      comp_mem_write_valid[sub] = 1'b1;
      comp_mem_write[sub] = '{
          kind: JOB_EVICT_WRITE,
          addr:
          stripe_addr_t
          '(
          CROWDED_WRITE_BASE + $urandom_range(SLAB_LIMIT - CROWDED_WRITE_BASE - 1)
          ),
          data: {20{$urandom()}},
          last: ((crowded_written % 8) == 7)
      };
      do begin
        @(posedge clk);
      end while (!mem_comp_write_ready[sub]);
      crowded_written++;
      @(negedge clk);
      comp_mem_write_valid[sub] = 1'b0;
    end
  endtask

  task automatic other_ports();
    slab_grant_t grant;
    epoch_t epoch;
    stripe_data_t data[7];
    stripe_data_t meta_data;
    int unsigned retries_before;
    bit request_done;

    // Init empties the allocator
    @(negedge clk);
    front_mem_alloc_init = 1'b1;
    @(negedge clk);
    front_mem_alloc_init = 1'b0;
    @(posedge clk);
    while (mem_front_alloc_busy) @(posedge clk);

    // A slab of class 7; the request completes together with its grant
    @(negedge clk);
    comp_mem_slab_valid = 1'b1;
    comp_mem_slab = '{slab_class: slab_class_t'(7), page: page_t'(5)};
    comp_mem_grant_ready = 1'b1;
    do begin
      @(posedge clk);
      request_done = mem_comp_slab_ready;
    end while (!mem_comp_grant_valid);
    grant = mem_comp_grant;
    checks++;
    if (!request_done) fail("slab request not taken with its grant");
    if (!grant.granted || (grant.slab_class != slab_class_t'(7)) ||
        (grant.start_stripe < stripe_addr_t'(ALLOC_BASE)) ||
        (grant.start_stripe + 7 > stripe_addr_t'(SLAB_LIMIT)) || (int'(grant.sub) >= SUBS)) begin
      fail($sformatf("bad grant %p", grant));
    end
    @(negedge clk);
    comp_mem_slab_valid = 1'b0;
    comp_mem_grant_ready = 1'b0;

    // Its stripes through the eviction port
    evict_done = 0;
    evict_last = 0;
    for (int stripe = 0; stripe < 7; stripe++) begin
      data[stripe] = {20{$urandom()}};
      @(negedge clk);
      comp_mem_write_valid[grant.sub] = 1'b1;
      comp_mem_write[grant.sub] = '{
          kind: JOB_EVICT_WRITE,
          addr: grant.start_stripe + stripe_addr_t'(stripe),
          data: data[stripe],
          last: (stripe == 6)
      };
      do begin
        @(posedge clk);
      end while (!mem_comp_write_ready[grant.sub]);
    end
    @(negedge clk);
    comp_mem_write_valid[grant.sub] = 1'b0;
    repeat (400) begin
      @(posedge clk);
      if (evict_done == 7) break;
    end
    checks++;
    if ((evict_done != 7) || (evict_last != 1)) begin
      fail($sformatf("eviction writes done %0d, last %0d", evict_done, evict_last));
    end
    for (int stripe = 0; stripe < 7; stripe++) begin
      stripe_data_t stored;
      if (grant.sub == 0) stored = g_ddr[0].model.backdoor_read(grant.start_stripe + stripe);
      else stored = g_ddr[1].model.backdoor_read(grant.start_stripe + stripe);
      if (stored != data[stripe]) fail($sformatf("eviction stripe %0d not stored", stripe));
    end

    // A map-table stripe written and read back on each subchannel
    for (int sub = 0; sub < SUBS; sub++) begin
      meta_data = {20{$urandom()}};
      meta_done = 0;
      @(negedge clk);
      front_mem_meta_write_valid[sub] = 1'b1;
      front_mem_meta_write[sub] = '{
          kind: JOB_MAP_WRITE,
          addr: stripe_addr_t'(3 + sub),
          data: meta_data,
          last: 1'b1
      };
      do begin
        @(posedge clk);
      end while (!mem_front_meta_write_ready[sub]);
      @(negedge clk);
      front_mem_meta_write_valid[sub] = 1'b0;
      front_mem_meta_read_valid[sub] = 1'b1;
      front_mem_meta_read[sub] = '{id: meta_id_t'(8'h40 + sub), addr: stripe_addr_t'(3 + sub)};
      do begin
        @(posedge clk);
      end while (!mem_front_meta_read_ready[sub]);
      @(negedge clk);
      front_mem_meta_read_valid[sub] = 1'b0;
      front_mem_meta_rsp_ready[sub]  = 1'b1;
      do begin
        @(posedge clk);
      end while (!mem_front_meta_rsp_valid[sub]);
      checks++;
      if ((mem_front_meta_rsp[sub].id != meta_id_t'(8'h40 + sub)) ||
          (mem_front_meta_rsp[sub].data != meta_data)) begin
        fail($sformatf("map stripe read back wrong on subchannel %0d", sub));
      end
      if (meta_done != 1) fail($sformatf("map write done %0d times", meta_done));
      @(negedge clk);
      front_mem_meta_rsp_ready[sub] = 1'b0;
    end

    // Deferred free: the slab comes back only after its reader leaves
    @(negedge clk);
    front_mem_reader_enter = 1'b1;
    @(posedge clk);
    epoch = mem_front_reader_epoch;
    @(negedge clk);
    front_mem_reader_enter = 1'b0;
    front_mem_free_valid = 1'b1;
    front_mem_free = '{
        sub: grant.sub,
        start_stripe: grant.start_stripe,
        slab_class: grant.slab_class
    };
    do begin
      @(posedge clk);
    end while (!mem_front_free_ready);
    @(negedge clk);
    front_mem_free_valid = 1'b0;
    retries_before = retries;
    repeat (100) @(posedge clk);
    checks++;
    if (retries != retries_before) fail("retry before the reader left");
    @(negedge clk);
    front_mem_reader_leave = 1'b1;
    front_mem_reader_leave_epoch = epoch;
    @(negedge clk);
    front_mem_reader_leave = 1'b0;
    repeat (100) @(posedge clk);
    checks++;
    if (retries == retries_before) fail("no retry after the slab was released");
    if (mem_csr_list_error) fail("free-list error");
    $display("other ports done at cycle %0d: grant sub %0d stripe %0d, free stripes %0d %0d", cycle,
             grant.sub, grant.start_stripe, mem_csr_free_stripes[0], mem_csr_free_stripes[1]);
  endtask

  initial begin
    string dir;
    int unsigned sent;
    if (!$value$plusargs("dir=%s", dir)) dir = "build/memory";
    trace = $test$plusargs("trace");
    first_rsp = 0;
    first_lzd_beat = 0;
    last_accept = 0;
    cycle = 0;
    last_progress = 0;
    evict_done = 0;
    evict_last = 0;
    meta_done = 0;
    retries = 0;
    errors = 0;
    checks = 0;
    crc_seen = 0;
    logs_seen = 0;
    crc_expected = 0;
    ecc_reads_all = 0;
    ecc_clear();
    latency_4k_max  = 0;
    latency_1k_max  = 0;
    fault_1k_max    = 0;
    fault_4k_max    = 0;
    long_4k_clean   = 0;
    long_4k_fault   = 0;
    fault_raw_max   = 0;
    fault_defl_max  = 0;
    fault_defl_4k_max = 0;
    fault_defl_4k_added = 0;
    deflate_resend_max = 0;
    deflate_rewind_max = 0;
    deflate_resends = 0;
    foreach (resend_start_cycle[sub]) resend_start_cycle[sub] = 0;
    foreach (restart_offer_cycle[slot]) restart_offer_cycle[slot] = -1;
    corrected_seen  = 0;
    uncorrectable_seen = 0;
    retries_seen    = 0;
    latency_raw_max = 0;
    first_cmd_max   = 0;
    foreach (latency_4k_line_max[line]) latency_4k_line_max[line] = 0;
    fill_ready_percent = 100;
    measure_first_cmd = 1'b0;
    measure_loaded = 1'b0;
    in_reset = 1'b0;
    clear_scoreboard();
    rst_n = 1'b0;
    idle_inputs();
    csr_cfg = '0;
    csr_cfg.slab_base = rga_csr_pkg::reg_t'(ALLOC_BASE);
    for (int sub = 0; sub < SUBS; sub++) csr_cfg.slab_limit[sub] = stripe_addr_t'(SLAB_LIMIT);
    csr_mem_latency = latency_t'(LATENCY);
    load_cases(dir);
    rival_enable = !$test$plusargs("fault_latency");
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    while (!mem_top_ready) @(posedge clk);
    $display("ready %0d cycles after reset", cycle - 4);

    // Idle reads, one at a time
    for (int index = 0; index < int'(job_total); index++) begin
      if (jobs[index].phase != PHASE_IDLE) continue;
      measure_first_cmd = 1'b1;
      send_job(index);
      wait_drained();
      if (!measure_first_cmd && (stripe_cmd_first - last_accept > first_cmd_max)) begin
        first_cmd_max = stripe_cmd_first - last_accept;
      end
      repeat (4) @(posedge clk);
    end
    $display("idle phase done at cycle %0d, %0d lines", cycle, lines_host);
    wait_idle();
    void'(ecc_compare("idle phase"));
    $display("idle phase: %0d ECC stripes read, %0d ECC fetches (target 0)", ecc_reads_seen,
             fetches_seen);

    // Deflate reads and then a paced stream of LZ4 and raw reads on one
    // subchannel. No read may take more than four times its idle bound, less
    // the front-end share, so the LZ4 reads must not wait for the decode.
    for (int index = 0; index < int'(job_total); index++) begin
      if (jobs[index].phase != PHASE_MIXED) continue;
      send_job(index);
      if (jobs[index].mode != MODE_DEFL_1K) repeat (40) @(posedge clk);
    end
    wait_drained();
    wait_idle();
    foreach (mixed_max[mode]) begin
      longint bound;
      case (mode)
        MODE_LZ4_4K: bound = 4 * (LATENCY + IDLE_BOUND_LZ4_4K) - FRONT_SHARE;
        MODE_DEFL_1K: bound = 4 * (LATENCY + IDLE_BOUND_DEFL_1K) - FRONT_SHARE;
        default: bound = 4 * (LATENCY + IDLE_BOUND_LZ4_1K) - FRONT_SHARE;
      endcase
      $display("mixed phase: %s host job accepted to line, worst %0d cycles (bound %0d)",
               mode.name(), mixed_max[mode], bound);
      if (mixed_max[mode] > bound) begin
        fail($sformatf(
             "mixed phase: %s read of %0d cycles, bound %0d", mode.name(), mixed_max[mode], bound));
      end
    end
    checks++;

    // Crowded subchannel: 16 host reads outstanding with distinct tags, most
    // of subchannel 0's being LZ4-4K reads, with LZ4-1K and raw reads of
    // subchannel 1, a fill chunk now and then and eviction stripes on both.
    // Every read must stay within four idle bounds less the front-end share,
    // which fails the run with +crowded_bound.
    crowded_free = 0;
    crowded_starved = 0;
    crowded_busy = 0;
    crowded_writes = 1'b1;
    fork
      crowded_writer();
    join_none
    for (int index = 0; index < int'(job_total); index++) begin
      if (jobs[index].phase != PHASE_CROWDED) continue;
      if (jobs[index].fill) begin
        while (fill_out >= 2) @(posedge clk);
      end else begin
        while (host_out >= 16) @(posedge clk);
      end
      send_job(index);
    end
    wait_drained();
    crowded_writes = 1'b0;
    repeat (8) @(posedge clk);
    wait_idle();
    foreach (crowded_max[mode]) begin
      longint bound;
      bound = 4 * (LATENCY + ((mode == MODE_LZ4_4K) ? IDLE_BOUND_LZ4_4K : IDLE_BOUND_LZ4_1K)) -
          FRONT_SHARE;
      $display("crowded phase: %0d %s reads, worst %0d cycles (bound %0d)", crowded_reads[mode],
               mode.name(), crowded_max[mode], bound);
      if (crowded_max[mode] > bound) begin
        if ($test$plusargs("crowded_bound")) begin
          fail($sformatf(
               "crowded phase: %s read of %0d cycles, bound %0d",
               mode.name(),
               crowded_max[mode],
               bound
               ));
        end else begin
          $display("crowded phase: %s bound missed (make test-memory-crowded fails on it)",
                   mode.name());
        end
      end
    end
    $display("crowded phase done at cycle %0d, %0d eviction stripes written", cycle,
             crowded_written);
    $display("crowded phase: LZ4 decoder cycles free %0d, open with no beat %0d, with a beat %0d",
             crowded_free, crowded_starved, crowded_busy);
    checks++;

    // Jobs with a failing segment one at a time, so each one's ECC reads can
    // be told apart: exactly the stripes of its codewords, once
    begin
      int unsigned failing;
      int unsigned wrong;
      failing = 0;
      wrong   = 0;
      for (int index = 0; index < int'(job_total); index++) begin
        int unsigned fetches_before;
        if (jobs[index].phase != PHASE_LOADED || jobs[index].crc_failures == 0) continue;
        fetches_before = fetches_seen;
        send_job(index);
        wait_drained();
        wait_idle();
        failing++;
        if (ecc_compare($sformatf("job %0d alone", index)) != 0) wrong++;
        if (fetches_seen - fetches_before != jobs[index].crc_failures) begin
          wrong++;
          fail($sformatf(
               "job %0d alone: %0d ECC fetches counted, expected %0d",
               index,
               fetches_seen - fetches_before,
               jobs[index].crc_failures
               ));
        end
      end
      checks += failing;
      $display("error phase: %0d failing jobs alone, %0d with wrong ECC reads, %0d stripe reads",
               failing, wrong, ecc_reads_seen);
    end

    // Device faults one job at a time: a single device anywhere, data or
    // check bytes, is corrected, and two devices fail only the lines that
    // depend on the damaged segment
    begin
      int unsigned faults;
      int unsigned wrong;
      int unsigned poisoned;
      faults = 0;
      wrong = 0;
      poisoned = 0;
      for (int index = 0; index < int'(job_total); index++) begin
        int unsigned fetches_before;
        int unsigned poison_before;
        if (jobs[index].phase != PHASE_FAULT) continue;
        fetches_before = fetches_seen;
        poison_before  = poison_log.size();
        send_job(index);
        wait_drained();
        wait_idle();
        faults++;
        if (ecc_compare($sformatf("fault job %0d", index)) != 0) wrong++;
        if (poison_compare(index, poison_before) != 0) wrong++;
        poisoned += poison_log.size() - poison_before;
        if (fetches_seen - fetches_before != jobs[index].crc_failures) begin
          wrong++;
          fail($sformatf(
               "fault job %0d: %0d ECC fetches counted, expected %0d",
               index,
               fetches_seen - fetches_before,
               jobs[index].crc_failures
               ));
        end
      end
      checks += faults;
      $display("fault phase: %0d jobs alone, %0d with wrong ECC reads, fetches or poison requests",
               faults, wrong);
      $display("fault phase: %0d poison requests", poisoned);
      $display("fault phase: %0d codewords corrected, %0d segments uncorrectable, %0d retries",
               corrected_seen, uncorrectable_seen, retries_seen);
      $display("  single-device LZ4-1K worst line %0d cycles, target L+72-12+L+48 = %0d",
               fault_1k_max, TARGET_1K + LATENCY + 48);
      $display("  single-device LZ4-4K worst line %0d cycles, target L+168-12+L+48 = %0d",
               fault_4k_max, TARGET_4K + LATENCY + 48);
      $display(
          "  single-device LZ4-4K 44-stripe chunk, line 63: %0d cycles, %0d over the clean read, target L+48 = %0d",
          long_4k_fault, long_4k_fault - long_4k_clean, LATENCY + 48);
      $display("  single-device raw worst line %0d cycles, target L+72-12+L+48 = %0d",
               fault_raw_max, TARGET_1K + LATENCY + 48);
      $display("  single-device Deflate-1K worst line %0d cycles, target L+720-12+L+48 = %0d",
               fault_defl_max, TARGET_DEFL_1K + LATENCY + 48);
      $display(
          "  single-device Deflate-4K line 35, worst %0d cycles, %0d over the clean read, target L+48 = %0d",
          fault_defl_4k_max, fault_defl_4k_added, LATENCY + 48);
      $display("  Deflate resends %0d: resend into integrity to first beat taken, worst %0d cycles",
               deflate_resends, deflate_resend_max);
      $display("  Deflate resends: first resent beat at its lane to taken, worst %0d cycles",
               deflate_rewind_max);
      // The bound is checked by its own target, which runs this testbench
      // with +fault_latency
      if ($test$plusargs("fault_latency")) begin
        if (fault_1k_max > longint'(TARGET_1K + LATENCY + 48)) begin
          fail("LZ4-1K single-device latency over target");
        end
        if (fault_4k_max > longint'(TARGET_4K + LATENCY + 48)) begin
          fail("LZ4-4K single-device latency over target");
        end
        if (fault_raw_max > longint'(TARGET_1K + LATENCY + 48)) begin
          fail("raw single-device latency over target");
        end
        if (fault_defl_max > longint'(TARGET_DEFL_1K + LATENCY + 48)) begin
          fail("Deflate-1K single-device latency over target");
        end
        if (fault_defl_4k_added > longint'(LATENCY + 48)) begin
          fail("Deflate-4K single-device added latency over target");
        end
      end
    end

    // Single-device faults in pairs, one job on each subchannel at once, with
    // the rival load on the map-table port
    begin
      int queue[2][$];
      int unsigned pairs;
      int unsigned fetches_before;
      int unsigned fetches_want;
      int unsigned poison_before;
      rival_enable = 1'b1;
      fault_pairs = 1'b1;
      pair_max = 0;
      pairs = 0;
      for (int index = 0; index < int'(job_total); index++) begin
        if (jobs[index].phase != PHASE_FAULT || jobs[index].bad_lines != 0 ||
            jobs[index].page == 21)
          continue;
        queue[jobs[index].sub%2].push_back(index);
      end
      while (queue[0].size() != 0 && queue[1].size() != 0) begin
        int first;
        int second;
        first = queue[0].pop_front();
        second = queue[1].pop_front();
        fetches_before = fetches_seen;
        fetches_want = jobs[first].crc_failures + jobs[second].crc_failures;
        poison_before = poison_log.size();
        send_job(first);
        send_job(second, 1'b1);
        wait_drained();
        wait_idle();
        pairs++;
        if (fetches_seen - fetches_before != fetches_want) begin
          fail($sformatf(
               "fault pair %0d and %0d: %0d ECC fetches counted, expected %0d",
               first,
               second,
               fetches_seen - fetches_before,
               fetches_want
               ));
        end
        if (poison_log.size() != poison_before) begin
          fail($sformatf("fault pair %0d and %0d: poison requested", first, second));
        end
      end
      void'(ecc_compare("fault pairs"));
      checks += pairs;
      fault_pairs  = 1'b0;
      rival_enable = !$test$plusargs("fault_latency");
      $display("fault pairs: %0d pairs on both subchannels at once, worst line %0d cycles", pairs,
               pair_max);
      $display("fault pairs: %0d rival decoder requests so far, %0d answered", rival_sent,
               rival_received);
    end

    // Loaded mix with fill backpressure and DRAM jitter
    fill_ready_percent = 60;
    g_ddr[0].model.set_jitter(8);
    g_ddr[1].model.set_jitter(8);
    g_ddr[0].model.set_ready_percent(85);
    g_ddr[1].model.set_ready_percent(85);
    measure_loaded = 1'b1;
    for (int index = 0; index < int'(job_total); index++) begin
      if (jobs[index].phase != PHASE_LOADED) continue;
      while (host_out + fill_out >= 24) @(posedge clk);
      send_job(index);
      repeat ($urandom_range(3)) @(posedge clk);
    end
    wait_drained();
    measure_loaded = 1'b0;
    foreach (loaded_max[mode]) begin
      $display("loaded phase: %s host job accepted to line, worst %0d cycles", mode.name(),
               loaded_max[mode]);
    end
    repeat (50) @(posedge clk);
    $display("loaded phase done at cycle %0d, %0d host and %0d fill lines", cycle, lines_host,
             lines_fill);
    $display("loaded phase: %0d reads queued behind an open LZ4 job", queued_reads);
    wait_idle();
    void'(ecc_compare("loaded phase"));
    $display("loaded phase: %0d poison requests since the start, expected %0d", poison_log.size(),
             poison_expected);
    if (poison_log.size() != poison_expected) fail("poison requests differ from the jobs sent");
    checks++;
    if ((fetches_seen != fetches_expected) || (fetches_seen != crc_expected)) begin
      fail($sformatf("ECC fetches counted %0d, expected %0d", fetches_seen, fetches_expected));
    end
    $display("ECC fetches before the reset: %0d counted, %0d expected, %0d stripe reads",
             fetches_seen, fetches_expected, ecc_reads_seen);
    if (crc_seen != crc_expected) begin
      fail($sformatf("CRC failures counted %0d, expected %0d", crc_seen, crc_expected));
    end
    if (logs_seen != crc_expected) begin
      fail($sformatf("CRC logs %0d, expected %0d", logs_seen, crc_expected));
    end
    $display("CRC failures before the reset: %0d counted, %0d logged, %0d expected", crc_seen,
             logs_seen, crc_expected);
    if (!mem_top_idle) fail("cluster not idle after the loaded phase");

    // Other ports: slabs, eviction stripes, map stripes, deferred free
    other_ports();

    // Reset in mid-traffic, then a job offered in the first cycle after it
    sent = 0;
    for (int index = 0; index < int'(job_total) && sent < 30; index++) begin
      if (jobs[index].phase != PHASE_LOADED || jobs[index].crc_failures != 0) continue;
      send_job(index);
      sent++;
    end
    repeat (60) @(posedge clk);
    apply_reset(3);
    for (int index = 0; index < int'(job_total); index++) begin
      if (jobs[index].phase == PHASE_LOADED && jobs[index].crc_failures == 0) begin
        send_job(index, 1'b1);
        break;
      end
    end
    sent = 0;
    for (int index = int'(job_total) - 1; index >= 0 && sent < 40; index--) begin
      if (jobs[index].phase != PHASE_LOADED) continue;
      while (host_out + fill_out >= 16) @(posedge clk);
      send_job(index);
      sent++;
    end
    wait_drained();
    repeat (50) @(posedge clk);
    if (!mem_top_idle) fail("cluster not idle after the reset phase");
    wait_idle();
    void'(ecc_compare("reset phase"));
    checks++;
    if (fetches_seen != fetches_expected) begin
      fail($sformatf("ECC fetches after the reset %0d, expected %0d", fetches_seen, fetches_expected
           ));
    end

    // Results
    begin
      longint ecc_reads;
      ecc_reads = longint'(g_ddr[0].model.ecc_reads_total + g_ddr[1].model.ecc_reads_total);
      if (ecc_reads != longint'(ecc_reads_all)) begin
        fail($sformatf(
             "DDR5 models counted %0d ECC-stripe reads, testbench %0d", ecc_reads, ecc_reads_all));
      end
      $display("ECC stripes read: %0d, all for failing segments (0 for error-free jobs)",
               ecc_reads);
    end
    $display("idle latency, job accepted to line (L = %0d):", LATENCY);
    $display("  LZ4-4K worst line %0d cycles, target L+168-12 = %0d", latency_4k_max, TARGET_4K);
    $display("  LZ4-4K line 0 %0d, line 31 %0d, line 63 %0d", latency_4k_line_max[0],
             latency_4k_line_max[31], latency_4k_line_max[63]);
    $display("  LZ4-1K worst line %0d cycles, target L+72-12 = %0d", latency_1k_max, TARGET_1K);
    $display("  raw worst line %0d cycles, target L+72-12 = %0d", latency_raw_max, TARGET_1K);
    $display("  accepted to first stripe command, worst %0d cycles", first_cmd_max);
    if (latency_4k_max > longint'(TARGET_4K)) fail("LZ4-4K idle latency over target");
    if (latency_1k_max > longint'(TARGET_1K)) fail("LZ4-1K idle latency over target");
    if (latency_raw_max > longint'(TARGET_1K)) fail("raw idle latency over target");
    if (errors == 0) begin
      $display("PASS rga_top_memory_tb: %0d checks, %0d host and %0d fill lines, %0d cycles",
               checks, lines_host, lines_fill, cycle);
    end else begin
      $display("FAIL rga_top_memory_tb: %0d errors, %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
