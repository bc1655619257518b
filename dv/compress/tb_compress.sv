// Compression cluster testbench: corpus pages in, slabs and stripes out, checked by check_compress.py
`include "plan.vh"

module tb_compress;
  import rga_pkg::*;

  localparam rga_cfg_t CFG = CFG_SMALL;
  localparam int unsigned LANES = CFG.compressors;
  localparam int unsigned SUBS = CFG.subchannels;
  localparam int unsigned ENTRIES = `COMPRESS_ENTRIES;
  localparam int unsigned DONE_SLOTS = 512;
  localparam longint unsigned WATCHDOG_CYCLES = 120000;
  localparam int unsigned PHASE_RESET = 0;
  localparam int unsigned PHASE_RANDOM = 1;
  localparam int unsigned PHASE_RATE = 2;
  localparam int unsigned PHASE_DEFLATE = 3;
  localparam int unsigned RESET_AFTER = 700;
  localparam logic [31:0] SLAB_BASE = 32'd4096;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint unsigned cycle = 0;
  int log_file;

  always #2 clk = !clk;

  // Reset falls before the first edge, so the asynchronous reset takes hold at once
  initial #1 rst_n = 1'b0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "tb_compress: watchdog expired after %0d cycles", cycle);
    end
  end

  // Plan and page lines
  int plan_phase[ENTRIES];
  int plan_lane[ENTRIES];
  int plan_page[ENTRIES];
  int plan_frame[ENTRIES];
  int plan_refused[ENTRIES];
  logic [63:0] plan_mask[ENTRIES];
  logic [LINE_BITS-1:0] line_mem[ENTRIES*LINES_PER_PAGE];

  // Traffic settings of the running phase
  int phase;
  int line_gap_percent;
  int write_ready_percent;
  int front_ready_percent;
  int slab_delay_max;
  int late_done_percent;
  longint unsigned done_stall_from = 0;
  longint unsigned done_stall_until = 0;

  // DUT ports
  rga_csr_pkg::csr_cfg_t csr_cfg;
  logic comp_top_idle;
  logic comp_csr_withdrawn;
  logic front_comp_line_valid[LANES];
  logic comp_front_line_ready[LANES];
  rga_pbuf_pkg::pbuf_stream_line_t front_comp_line[LANES];
  logic comp_front_commit_valid;
  logic front_comp_commit_ready;
  evict_commit_t comp_front_commit;
  logic comp_front_withdraw_valid;
  logic front_comp_withdraw_ready;
  evict_job_t comp_front_withdraw;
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
  rga_chan_pkg::chan_write_done_t mem_comp_write_done[SUBS];

  rga_top_compress #(
      .CFG(CFG)
  ) dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .csr_cfg                  (csr_cfg),
      .comp_top_idle            (comp_top_idle),
      .comp_csr_withdrawn       (comp_csr_withdrawn),
      .front_comp_line_valid    (front_comp_line_valid),
      .comp_front_line_ready    (comp_front_line_ready),
      .front_comp_line          (front_comp_line),
      .comp_front_commit_valid  (comp_front_commit_valid),
      .front_comp_commit_ready  (front_comp_commit_ready),
      .comp_front_commit        (comp_front_commit),
      .comp_front_withdraw_valid(comp_front_withdraw_valid),
      .front_comp_withdraw_ready(front_comp_withdraw_ready),
      .comp_front_withdraw      (comp_front_withdraw),
      .comp_mem_slab_valid      (comp_mem_slab_valid),
      .mem_comp_slab_ready      (mem_comp_slab_ready),
      .comp_mem_slab            (comp_mem_slab),
      .mem_comp_grant_valid     (mem_comp_grant_valid),
      .comp_mem_grant_ready     (comp_mem_grant_ready),
      .mem_comp_grant           (mem_comp_grant),
      .comp_mem_write_valid     (comp_mem_write_valid),
      .mem_comp_write_ready     (mem_comp_write_ready),
      .comp_mem_write           (comp_mem_write),
      .mem_comp_write_done_valid(mem_comp_write_done_valid),
      .mem_comp_write_done      (mem_comp_write_done)
  );

  // Register values at reset
  always_comb begin
    csr_cfg = '0;
    csr_cfg.mu_blk = 16'h0140;
    csr_cfg.mu_huff = 16'h0100;
    csr_cfg.phi = 8'h40;
    csr_cfg.seg_log2 = 2'd2;
    csr_cfg.deflate_enable = 1'b0;
    // Deflate allowed, and kept whenever it is smaller than LZ4
    if (phase == PHASE_DEFLATE) begin
      csr_cfg.phi = 8'hff;
      csr_cfg.deflate_enable = 1'b1;
    end
  end

  function automatic int next_entry(input int lane, input int after);
    for (int entry = after + 1; entry < ENTRIES; entry++) begin
      if (plan_phase[entry] == phase && plan_lane[entry] == lane) begin
        return entry;
      end
    end
    return -1;
  endfunction

  function automatic bit chance(input int percent);
    return ($urandom % 100) < percent;
  endfunction

  // Page-buffer streams, lines held until taken
  int stream_entry[LANES];
  int stream_line[LANES];
  bit stream_restart;

  always @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      bit taken;
      taken = front_comp_line_valid[lane] && comp_front_line_ready[lane];
      if (stream_restart) begin
        stream_entry[lane] = next_entry(lane, -1);
        stream_line[lane]  = 0;
      end else if (taken) begin
        stream_line[lane] = stream_line[lane] + 1;
        if (stream_line[lane] == LINES_PER_PAGE) begin
          stream_line[lane]  = 0;
          stream_entry[lane] = next_entry(lane, stream_entry[lane]);
        end
      end
      if (stream_restart || taken || !front_comp_line_valid[lane]) begin
        if (stream_entry[lane] >= 0 && !chance(line_gap_percent)) begin
          int entry;
          int line;
          rga_pbuf_pkg::pbuf_stream_line_t offer;
          entry = stream_entry[lane];
          line = stream_line[lane];
          offer.page = page_t'(plan_page[entry]);
          offer.frame = frame_t'(plan_frame[entry]);
          offer.line = line_t'(line);
          offer.data = line_mem[entry*LINES_PER_PAGE+line];
          offer.poison = plan_mask[entry][line];
          offer.last = (line == LINES_PER_PAGE - 1);
          front_comp_line_valid[lane] <= 1'b1;
          front_comp_line[lane] <= offer;
        end else begin
          front_comp_line_valid[lane] <= 1'b0;
        end
      end
    end
  end

  // Slab allocator model: one request at a time, answered with the handshake
  // (as rga_alloc does) or accepted first and answered later
  typedef enum logic [1:0] {
    SLAB_IDLE,
    SLAB_WAIT,
    SLAB_GRANT
  } slab_state_e;

  slab_state_e slab_state;
  int slab_wait;
  bit slab_together;
  logic slab_early_ready;
  slab_req_t slab_request;
  int slab_turn;
  logic [31:0] slab_bump[SUBS];

  function automatic bit page_refused(input page_t page);
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (page_t'(plan_page[entry]) == page) begin
        return plan_refused[entry] != 0;
      end
    end
    return 1'b0;
  endfunction

  assign mem_comp_slab_ready = slab_early_ready ||
      (slab_together && slab_state == SLAB_GRANT && mem_comp_grant_valid && comp_mem_grant_ready);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slab_state <= SLAB_IDLE;
      slab_early_ready <= 1'b0;
      mem_comp_grant_valid <= 1'b0;
      slab_turn = 0;
      for (int sub = 0; sub < SUBS; sub++) begin
        slab_bump[sub] = SLAB_BASE;
      end
    end else begin
      slab_early_ready <= 1'b0;
      unique case (slab_state)
        SLAB_IDLE: begin
          if (comp_mem_slab_valid) begin
            slab_together = (phase == PHASE_RATE) || chance(50);
            slab_request = comp_mem_slab;
            slab_wait = (phase == PHASE_RATE) ? 3 : int'($urandom % (slab_delay_max + 1));
            slab_early_ready <= !slab_together;
            slab_state <= SLAB_WAIT;
          end
        end
        SLAB_WAIT: begin
          if (slab_wait == 0) begin
            mem_comp_grant_valid <= 1'b1;
            if (page_refused(slab_request.page)) begin
              mem_comp_grant.granted <= 1'b0;
              mem_comp_grant.sub <= sub_t'($urandom);
              mem_comp_grant.start_stripe <= $urandom;
              mem_comp_grant.slab_class <= '0;
            end else begin
              mem_comp_grant.granted <= 1'b1;
              mem_comp_grant.sub <= sub_t'(slab_turn);
              mem_comp_grant.start_stripe <= slab_bump[slab_turn];
              mem_comp_grant.slab_class <= slab_request.slab_class;
              slab_bump[slab_turn] = slab_bump[slab_turn] + 32'(slab_request.slab_class);
              slab_turn = (slab_turn + 1) % SUBS;
            end
            slab_state <= SLAB_GRANT;
          end else begin
            slab_wait = slab_wait - 1;
          end
        end
        default: begin
          if (mem_comp_grant_valid && comp_mem_grant_ready) begin
            mem_comp_grant_valid <= 1'b0;
            slab_state <= SLAB_IDLE;
          end
        end
      endcase
    end
  end

  // Stripe ports: random ready, completions in acceptance order, some late
  longint unsigned done_time[SUBS][DONE_SLOTS];
  rga_chan_pkg::chan_write_done_t done_entry[SUBS][DONE_SLOTS];
  int done_head[SUBS];
  int done_tail[SUBS];
  longint unsigned done_last[SUBS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int sub = 0; sub < SUBS; sub++) begin
        mem_comp_write_ready[sub] <= 1'b0;
        mem_comp_write_done_valid[sub] <= 1'b0;
        done_head[sub] = 0;
        done_tail[sub] = 0;
        done_last[sub] = 0;
      end
    end else begin
      for (int sub = 0; sub < SUBS; sub++) begin
        mem_comp_write_ready[sub] <= chance(write_ready_percent);
        if (comp_mem_write_valid[sub] && mem_comp_write_ready[sub]) begin
          longint unsigned due;
          due = cycle + 1 + longint'($urandom % 4);
          if (comp_mem_write[sub].last && chance(late_done_percent)) begin
            due = due + 600 + longint'($urandom % 900);
          end
          if (due <= done_last[sub]) begin
            due = done_last[sub] + 1;
          end
          done_last[sub] = due;
          done_time[sub][done_tail[sub]] = due;
          done_entry[sub][done_tail[sub]] = '{
              kind: comp_mem_write[sub].kind,
              addr: comp_mem_write[sub].addr,
              last: comp_mem_write[sub].last
          };
          done_tail[sub] = (done_tail[sub] + 1) % DONE_SLOTS;
        end
        mem_comp_write_done_valid[sub] <= 1'b0;
        if (done_head[sub] != done_tail[sub] && done_time[sub][done_head[sub]] <= cycle &&
            !(cycle >= done_stall_from && cycle < done_stall_until)) begin
          mem_comp_write_done_valid[sub] <= 1'b1;
          mem_comp_write_done[sub] <= done_entry[sub][done_head[sub]];
          done_head[sub] = (done_head[sub] + 1) % DONE_SLOTS;
        end
      end
    end
  end

  // Commit and withdraw ready
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_comp_commit_ready   <= 1'b0;
      front_comp_withdraw_ready <= 1'b0;
    end else begin
      front_comp_commit_ready   <= chance(front_ready_percent);
      front_comp_withdraw_ready <= chance(front_ready_percent);
    end
  end

  // Event log for the checker, sampled where the DUT samples
  int finished_pages = 0;
  // Candidate sizes of every page as it enters the mode rule, read from each
  // encoder's select inputs, for the rule check in check_compress.py
  for (genvar lane = 0; lane < LANES; lane++) begin : g_candidates
    always @(posedge clk) begin
      if (rst_n && dut.g_lane[lane].compress_lane.enc.top_select_valid
          && dut.g_lane[lane].compress_lane.enc.top_select_ready) begin
        $fwrite(
            log_file,
            "K %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n",
            cycle, lane, dut.g_lane[lane].compress_lane.enc.select.top_select_job.page,
            dut.g_lane[lane].compress_lane.enc.select.top_select_zero,
            dut.g_lane[lane].compress_lane.enc.select.top_select_size_4k,
            dut.g_lane[lane].compress_lane.enc.select.top_select_size_1k[0],
            dut.g_lane[lane].compress_lane.enc.select.top_select_size_1k[1],
            dut.g_lane[lane].compress_lane.enc.select.top_select_size_1k[2],
            dut.g_lane[lane].compress_lane.enc.select.top_select_size_1k[3],
            dut.g_lane[lane].compress_lane.enc.csr_enc_mu_blk,
            dut.g_lane[lane].compress_lane.enc.csr_enc_mu_huff,
            dut.g_lane[lane].compress_lane.enc.csr_enc_phi,
            dut.g_lane[lane].compress_lane.enc.csr_enc_seg_log2,
            dut.g_lane[lane].compress_lane.enc.csr_enc_deflate_enable,
            dut.g_lane[lane].compress_lane.enc.deflate_select_sizes.valid,
            dut.g_lane[lane].compress_lane.enc.deflate_select_sizes.size_4k,
            dut.g_lane[lane].compress_lane.enc.deflate_select_sizes.size_1k[0],
            dut.g_lane[lane].compress_lane.enc.deflate_select_sizes.size_1k[1],
            dut.g_lane[lane].compress_lane.enc.deflate_select_sizes.size_1k[2],
            dut.g_lane[lane].compress_lane.enc.deflate_select_sizes.size_1k[3]);
      end
    end
  end

  int withdraw_pulses = 0;
  int withdraw_taken = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (front_comp_line_valid[lane] && comp_front_line_ready[lane]) begin
          if (front_comp_line[lane].line == '0) begin
            $fwrite(log_file, "S %0d %0d %0d\n", cycle, lane, front_comp_line[lane].page);
          end
          if (front_comp_line[lane].last) begin
            $fwrite(log_file, "E %0d %0d %0d\n", cycle, lane, front_comp_line[lane].page);
          end
        end
      end
      if (comp_mem_grant_ready && mem_comp_grant_valid) begin
        $fwrite(log_file, "G %0d %0d %0d %0d %0d %0d\n", cycle, slab_request.page,
                mem_comp_grant.granted, mem_comp_grant.sub, mem_comp_grant.start_stripe,
                mem_comp_grant.slab_class);
      end
      for (int sub = 0; sub < SUBS; sub++) begin
        if (comp_mem_write_valid[sub] && mem_comp_write_ready[sub]) begin
          $fwrite(log_file, "W %0d %0d %0d %0d %0d %h\n", cycle, sub, comp_mem_write[sub].addr,
                  comp_mem_write[sub].last, comp_mem_write[sub].kind, comp_mem_write[sub].data);
        end
        if (mem_comp_write_done_valid[sub]) begin
          $fwrite(log_file, "D %0d %0d %0d %0d\n", cycle, sub, mem_comp_write_done[sub].addr,
                  mem_comp_write_done[sub].last);
        end
      end
      if (comp_front_commit_valid && front_comp_commit_ready) begin
        $fwrite(log_file, "C %0d %0d %0d %h\n", cycle, comp_front_commit.page,
                comp_front_commit.frame, comp_front_commit.entry);
      end
      if (comp_front_withdraw_valid && front_comp_withdraw_ready) begin
        $fwrite(log_file, "X %0d %0d %0d\n", cycle, comp_front_withdraw.page,
                comp_front_withdraw.frame);
        withdraw_taken <= withdraw_taken + 1;
      end
      finished_pages <= finished_pages + int'(comp_front_commit_valid && front_comp_commit_ready) +
          int'(comp_front_withdraw_valid && front_comp_withdraw_ready);
      if (comp_csr_withdrawn) begin
        withdraw_pulses <= withdraw_pulses + 1;
      end
    end
  end

  function automatic int phase_pages(input int which);
    int count;
    count = 0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (plan_phase[entry] == which) begin
        count++;
      end
    end
    return count;
  endfunction

  // Control changes at the falling edge, away from the sampling edge

  // Streams restart on the phase's first page of each lane
  task automatic restart_streams(input int which);
    phase = which;
    stream_restart = 1'b1;
    @(negedge clk);
    stream_restart = 1'b0;
  endtask

  task automatic run_phase(input int which, input string name);
    longint unsigned start;
    int base;
    start = cycle;
    base  = finished_pages;
    while (finished_pages - base < phase_pages(
        which
    )) begin
      @(negedge clk);
    end
    while (!comp_top_idle) begin
      @(negedge clk);
    end
    $display("tb_compress: phase %s, %0d pages in %0d cycles", name, finished_pages - base,
             cycle - start);
  endtask

  initial begin
    string folder;
    int plan_file;
    if (!$value$plusargs("dir=%s", folder)) begin
      $fatal(1, "tb_compress: +dir= missing");
    end
    plan_file = $fopen({folder, "/plan.txt"}, "r");
    if (plan_file == 0) begin
      $fatal(1, "tb_compress: no plan in %s", folder);
    end
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if ($fscanf(
              plan_file,
              "%d %d %d %d %d %h\n",
              plan_phase[entry],
              plan_lane[entry],
              plan_page[entry],
              plan_frame[entry],
              plan_refused[entry],
              plan_mask[entry]
          ) != 6) begin
        $fatal(1, "tb_compress: plan line %0d unreadable", entry);
      end
    end
    $fclose(plan_file);
    $readmemh({folder, "/lines.hex"}, line_mem);
    log_file = $fopen({folder, "/events.log"}, "w");

    // Lines are offered during reset and must wait
    phase = PHASE_RESET;
    line_gap_percent = 10;
    write_ready_percent = 70;
    front_ready_percent = 60;
    slab_delay_max = 20;
    late_done_percent = 0;
    restart_streams(PHASE_RESET);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (RESET_AFTER) @(negedge clk);

    // Reset in the middle of the first pages, then the checked phases
    rst_n = 1'b0;
    $fwrite(log_file, "R %0d\n", cycle);
    line_gap_percent = 25;
    write_ready_percent = 60;
    front_ready_percent = 50;
    slab_delay_max = 60;
    late_done_percent = 30;
    restart_streams(PHASE_RANDOM);
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    // No write completes for a while, which fills the commit holds
    done_stall_from = cycle + 1500;
    done_stall_until = cycle + 5500;
    run_phase(PHASE_RANDOM, "random");

    line_gap_percent = 0;
    write_ready_percent = 100;
    front_ready_percent = 100;
    late_done_percent = 0;
    $fwrite(log_file, "M %0d\n", cycle);
    restart_streams(PHASE_RATE);
    run_phase(PHASE_RATE, "rate");

    line_gap_percent = 25;
    write_ready_percent = 60;
    front_ready_percent = 50;
    late_done_percent = 30;
    $fwrite(log_file, "N %0d\n", cycle);
    restart_streams(PHASE_DEFLATE);
    run_phase(PHASE_DEFLATE, "deflate");

    if (withdraw_pulses != withdraw_taken) begin
      $fatal(1, "tb_compress: %0d withdrawn pulses for %0d withdraws", withdraw_pulses,
             withdraw_taken);
    end
    $fwrite(log_file, "F %0d\n", cycle);
    $fclose(log_file);
    $display("tb_compress: simulation finished at cycle %0d", cycle);
    $finish;
  end

endmodule
