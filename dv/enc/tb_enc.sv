// Encoder testbench: phases of pages from the case list, checked by enc_check.py
`include "sizes.vh"

module tb_enc;
  import rga_pkg::*;
  import rga_enc_pkg::*;

  localparam int unsigned PAGES = `ENC_PAGES;
  localparam int unsigned PHASES = `ENC_PHASES;
  localparam int unsigned SELECT_VECTORS = `ENC_SELECT_VECTORS;
  localparam int unsigned BEAT_BITS = $bits(lz_beat_t);
  localparam int unsigned PHASE_CYCLE_LIMIT = 40000;
  localparam int unsigned TRAFFIC_RANDOM = 0;
  localparam int unsigned TRAFFIC_BURST = 1;
  localparam int unsigned TRAFFIC_RESET = 2;
  localparam int unsigned HIST_SETS_PER_PAGE = rga_lzc_pkg::HIST_SETS;
  localparam int unsigned HIST_COPY_CYCLES = 80;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  // Stimulus
  logic [BEAT_BITS-1:0] beat_mem[PAGES*BEATS_PER_PAGE];
  logic [47:0] page_mem[PAGES];
  line_mask_t poison_mem[PAGES];
  logic [103:0] phase_mem[PHASES];
  logic [247:0] select_mem[SELECT_VECTORS];
  rga_lzc_pkg::hist_counts_t hist_mem[PAGES*HIST_SETS_PER_PAGE*rga_lzc_pkg::HIST_WORDS];
  logic [25:0] hist_totals_mem[PAGES*HIST_SETS_PER_PAGE];

  // DUT ports
  logic lzc_enc_job_valid;
  logic lzc_enc_job_ready;
  evict_job_t lzc_enc_job;
  line_mask_t lzc_enc_poison;
  logic lzc_enc_beat_valid;
  logic lzc_enc_beat_ready;
  lz_beat_t lzc_enc_beat;
  lz_page_end_t lzc_enc_page_end;
  logic [15:0] csr_mu_blk;
  logic [15:0] csr_mu_huff;
  logic [15:0] csr_phi;
  logic [1:0] csr_seg_log2;
  logic csr_deflate_enable;
  logic enc_alloc_req_valid;
  logic enc_alloc_req_ready;
  slab_req_t enc_alloc_req;
  logic alloc_enc_grant_valid;
  logic alloc_enc_grant_ready;
  slab_grant_t alloc_enc_grant;
  logic enc_pbuf_withdraw_valid;
  logic enc_pbuf_withdraw_ready;
  evict_job_t enc_pbuf_withdraw_job;
  logic enc_integ_commit_valid;
  logic enc_integ_commit_ready;
  evict_commit_t enc_integ_commit;
  line_poison_t enc_integ_poison;
  logic enc_integ_chunk_valid;
  logic enc_integ_chunk_ready;
  chunk_beat_t enc_integ_chunk;
  logic lzc_enc_hist_done_valid;
  rga_lzc_pkg::hist_done_t lzc_enc_hist_done;
  logic enc_lzc_hist_read;
  rga_lzc_pkg::hist_addr_t enc_lzc_hist_addr;
  rga_lzc_pkg::hist_counts_t lzc_enc_hist_counts;
  logic enc_lzc_hist_release;

  rga_enc dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .lzc_enc_job_valid      (lzc_enc_job_valid),
      .lzc_enc_job_ready      (lzc_enc_job_ready),
      .lzc_enc_job            (lzc_enc_job),
      .lzc_enc_poison         (lzc_enc_poison),
      .lzc_enc_beat_valid     (lzc_enc_beat_valid),
      .lzc_enc_beat_ready     (lzc_enc_beat_ready),
      .lzc_enc_beat           (lzc_enc_beat),
      .lzc_enc_page_end       (lzc_enc_page_end),
      .lzc_enc_hist_done_valid(lzc_enc_hist_done_valid),
      .lzc_enc_hist_done      (lzc_enc_hist_done),
      .enc_lzc_hist_read      (enc_lzc_hist_read),
      .enc_lzc_hist_addr      (enc_lzc_hist_addr),
      .lzc_enc_hist_counts    (lzc_enc_hist_counts),
      .enc_lzc_hist_release   (enc_lzc_hist_release),
      .csr_enc_mu_blk         (csr_mu_blk),
      .csr_enc_mu_huff        (csr_mu_huff),
      .csr_enc_phi            (csr_phi),
      .csr_enc_seg_log2       (csr_seg_log2),
      .csr_enc_deflate_enable (csr_deflate_enable),
      .enc_alloc_req_valid    (enc_alloc_req_valid),
      .enc_alloc_req_ready    (enc_alloc_req_ready),
      .enc_alloc_req          (enc_alloc_req),
      .alloc_enc_grant_valid  (alloc_enc_grant_valid),
      .alloc_enc_grant_ready  (alloc_enc_grant_ready),
      .alloc_enc_grant        (alloc_enc_grant),
      .enc_pbuf_withdraw_valid(enc_pbuf_withdraw_valid),
      .enc_pbuf_withdraw_ready(enc_pbuf_withdraw_ready),
      .enc_pbuf_withdraw_job  (enc_pbuf_withdraw_job),
      .enc_integ_commit_valid (enc_integ_commit_valid),
      .enc_integ_commit_ready (enc_integ_commit_ready),
      .enc_integ_commit       (enc_integ_commit),
      .enc_integ_poison       (enc_integ_poison),
      .enc_integ_chunk_valid  (enc_integ_chunk_valid),
      .enc_integ_chunk_ready  (enc_integ_chunk_ready),
      .enc_integ_chunk        (enc_integ_chunk)
  );

  // Phase control
  int   log_file;
  int   cycle = 0;
  int   phase_cycle = 0;
  logic phase_active = 1'b0;
  int   traffic = 0;
  int   phase_first = 0;
  int   phase_count = 0;
  int   pages_done = 0;
  int   errors = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic logic chance(int percent);
    return ($urandom_range(99) < percent);
  endfunction

  // Job driver
  int job_next;

  always @(posedge clk) begin
    if (!phase_active) begin
      lzc_enc_job_valid <= 1'b0;
      job_next <= phase_first;
    end else begin
      if (lzc_enc_job_valid && lzc_enc_job_ready) begin
        job_next <= job_next + 1;
      end
      if ((lzc_enc_job_valid && !lzc_enc_job_ready)) begin
        lzc_enc_job_valid <= 1'b1;
      end else begin
        int upcoming;
        upcoming = job_next + int'(lzc_enc_job_valid && lzc_enc_job_ready);
        if ((upcoming < phase_first + phase_count) && ((traffic == TRAFFIC_BURST) || chance(
                40
            ))) begin
          lzc_enc_job_valid <= 1'b1;
          lzc_enc_job.page <= PAGE_WIDTH'(page_mem[upcoming][27:0]);
          lzc_enc_job.frame <= FRAME_INDEX_WIDTH'(page_mem[upcoming][35:28]);
          lzc_enc_poison <= poison_mem[upcoming];
        end else begin
          lzc_enc_job_valid <= 1'b0;
        end
      end
    end
  end

  // Beat driver
  int beat_next;
  int page_start_cycle[PAGES];
  int page_end_cycle  [PAGES];

  always @(posedge clk) begin
    if (!phase_active) begin
      lzc_enc_beat_valid <= 1'b0;
      beat_next <= phase_first * BEATS_PER_PAGE;
    end else begin
      int upcoming;
      upcoming = beat_next;
      if (lzc_enc_beat_valid && lzc_enc_beat_ready) begin
        upcoming = beat_next + 1;
        beat_next <= upcoming;
        if (lzc_enc_beat.beat == '0) begin
          page_start_cycle[beat_next/BEATS_PER_PAGE] = cycle;
        end
        if (lzc_enc_beat.last) begin
          page_end_cycle[beat_next/BEATS_PER_PAGE] = cycle;
        end
      end
      if (lzc_enc_beat_valid && !lzc_enc_beat_ready) begin
        lzc_enc_beat_valid <= 1'b1;
      end else if ((upcoming < (phase_first + phase_count) * BEATS_PER_PAGE) && hist_slot_free(
              upcoming
          ) && ((traffic == TRAFFIC_BURST) || chance(
              85
          ))) begin
        lzc_enc_beat_valid <= 1'b1;
        lzc_enc_beat <= lz_beat_t'(beat_mem[upcoming]);
        lzc_enc_page_end.zero_page <= page_mem[upcoming/BEATS_PER_PAGE][36] &&
            (upcoming % BEATS_PER_PAGE == BEATS_PER_PAGE - 1);
      end else begin
        lzc_enc_beat_valid <= 1'b0;
      end
    end
  end

  // Histogram model of the compressor. A page's sets are announced in the
  // compressor's order (chunks 0 to 3, then the 4 KB set) a copy time after
  // their last beat, into page slot k mod 2 of the k-th page since reset. The
  // first beat of page k waits until page k - 2 has been released, which is
  // when the compressor would hold its beats.
  typedef struct {
    int page_index;
    int slot;
    int set;
    int due;
  } hist_pending_t;
  hist_pending_t hist_queue[$];
  int hist_pages_started;
  int hist_released;
  int hist_page_of_slot[2];
  int hist_slot_of[int];
  int hist_started[int];
  int hist_last_due;

  function automatic logic hist_slot_free(int beat_index);
    return (beat_index % BEATS_PER_PAGE != 0) || (hist_pages_started < hist_released + 2);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      hist_queue.delete();
      hist_pages_started <= 0;
      hist_released <= 0;
      hist_last_due <= 0;
      lzc_enc_hist_done_valid <= 1'b0;
    end else begin
      int page_index;
      int beat;
      int due;
      lzc_enc_hist_done_valid <= 1'b0;
      if (lzc_enc_beat_valid && lzc_enc_beat_ready) begin
        page_index = beat_next / BEATS_PER_PAGE;
        beat = beat_next % BEATS_PER_PAGE;
        if (beat == 0) begin
          hist_started[hist_pages_started] = page_index;
          hist_page_of_slot[hist_pages_started%2] = page_index;
          hist_slot_of[page_index] = hist_pages_started % 2;
          hist_pages_started <= hist_pages_started + 1;
        end
        if (beat % BEATS_PER_1K == BEATS_PER_1K - 1) begin
          due = cycle + HIST_COPY_CYCLES + ((traffic == TRAFFIC_BURST) ? 0 : $urandom_range(60));
          if (due <= hist_last_due) due = hist_last_due + 1;
          hist_queue.push_back('{page_index, hist_slot_of[page_index], 1 + beat / BEATS_PER_1K, due
                               });
          if (beat == BEATS_PER_PAGE - 1) begin
            hist_queue.push_back('{page_index, hist_slot_of[page_index], 0, due + HIST_COPY_CYCLES
                                 });
            due = due + HIST_COPY_CYCLES;
          end
          hist_last_due <= due;
        end
      end
      if (hist_queue.size() != 0 && hist_queue[0].due <= cycle) begin
        hist_pending_t entry;
        entry = hist_queue.pop_front();
        lzc_enc_hist_done_valid <= 1'b1;
        lzc_enc_hist_done.page_select <= 1'(entry.slot);
        lzc_enc_hist_done.set <= 3'(entry.set);
        lzc_enc_hist_done.totals <= hist_totals_mem[entry.page_index*HIST_SETS_PER_PAGE+entry.set];
      end
      if (enc_lzc_hist_release) begin
        hist_released <= hist_released + 1;
      end
    end
  end

  always @(posedge clk) begin
    if (enc_lzc_hist_read) begin
      lzc_enc_hist_counts <= hist_mem[(hist_page_of_slot[enc_lzc_hist_addr.page_select]*
          HIST_SETS_PER_PAGE+int'(enc_lzc_hist_addr.set))*rga_lzc_pkg::HIST_WORDS+
          int'(enc_lzc_hist_addr.word)];
    end
  end

  // Deflate candidate sizes as they leave their queue, in page order since reset
  int sizes_taken;

  always @(posedge clk) begin
    if (!rst_n) begin
      sizes_taken <= 0;
    end else if (dut.huff_top_sizes_valid && dut.huff_top_sizes_ready) begin
      $fdisplay(log_file, "D %0d %0d %0d %0d %0d %0d", hist_started[sizes_taken],
                dut.huff_top_sizes.size_4k, dut.huff_top_sizes.size_1k[0],
                dut.huff_top_sizes.size_1k[1], dut.huff_top_sizes.size_1k[2],
                dut.huff_top_sizes.size_1k[3]);
      sizes_taken <= sizes_taken + 1;
    end
  end

  // Allocator model: either grants after accepting the request, or completes the
  // request handshake together with the grant as rga_alloc does
  typedef struct {
    int page_index;
    slab_class_t slab_class;
    int due;
  } slab_pending_t;
  slab_pending_t slab_queue[$];
  int page_of[int];
  logic joined_q;
  logic request_ready_q;
  int joined_due;

  assign enc_alloc_req_ready = joined_q ? (alloc_enc_grant_valid && alloc_enc_grant_ready) :
      request_ready_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      request_ready_q <= 1'b0;
      alloc_enc_grant_valid <= 1'b0;
      joined_q <= 1'b0;
      joined_due <= 0;
      slab_queue.delete();
    end else begin
      request_ready_q <= !joined_q && ((traffic == TRAFFIC_BURST) || chance(60));
      if (enc_alloc_req_valid && enc_alloc_req_ready) begin
        slab_pending_t request;
        request.page_index = page_of[int'(enc_alloc_req.page)];
        request.slab_class = enc_alloc_req.slab_class;
        request.due = cycle + ((traffic == TRAFFIC_BURST) ? 0 : $urandom_range(30));
        if (!joined_q) begin
          slab_queue.push_back(request);
        end
        $fdisplay(log_file, "Q %0d %0d", request.page_index, enc_alloc_req.slab_class);
      end
      if (alloc_enc_grant_valid && alloc_enc_grant_ready) begin
        $fdisplay(log_file, "G %0d %0d %0d %0d %0d",
                  joined_q ? page_of[int'(enc_alloc_req.page)] : slab_queue[0].page_index,
                  alloc_enc_grant.granted, alloc_enc_grant.sub, alloc_enc_grant.start_stripe,
                  alloc_enc_grant.slab_class);
        if (!joined_q) begin
          void'(slab_queue.pop_front());
        end
        alloc_enc_grant_valid <= 1'b0;
        joined_q <= chance(50);
      end else if (joined_q) begin
        if (!enc_alloc_req_valid) begin
          joined_due <= cycle + ((traffic == TRAFFIC_BURST) ? 0 : $urandom_range(30));
        end else if (!alloc_enc_grant_valid && (joined_due <= cycle)) begin
          alloc_enc_grant_valid <= 1'b1;
          alloc_enc_grant.granted <= !page_mem[page_of[int'(enc_alloc_req.page)]][37];
          alloc_enc_grant.sub <= SUB_WIDTH'($urandom);
          alloc_enc_grant.start_stripe <= $urandom;
          alloc_enc_grant.slab_class <= enc_alloc_req.slab_class;
        end
      end else if (!alloc_enc_grant_valid && (slab_queue.size() != 0) &&
                   (slab_queue[0].due <= cycle)) begin
        alloc_enc_grant_valid <= 1'b1;
        alloc_enc_grant.granted <= !page_mem[slab_queue[0].page_index][37];
        alloc_enc_grant.sub <= SUB_WIDTH'($urandom);
        alloc_enc_grant.start_stripe <= $urandom;
        alloc_enc_grant.slab_class <= slab_queue[0].slab_class;
      end
    end
  end

  // Sinks
  always @(posedge clk) begin
    if (!rst_n) begin
      enc_integ_commit_ready  <= 1'b0;
      enc_integ_chunk_ready   <= 1'b0;
      enc_pbuf_withdraw_ready <= 1'b0;
    end else begin
      enc_integ_commit_ready  <= (traffic == TRAFFIC_BURST) || chance(50);
      enc_integ_chunk_ready   <= (traffic == TRAFFIC_BURST) || chance(70);
      enc_pbuf_withdraw_ready <= (traffic == TRAFFIC_BURST) || chance(50);
    end
  end

  // Output log and page completion
  int current_page;
  int page_done_cycle[PAGES];

  always @(posedge clk) begin
    if (rst_n) begin
      if (enc_integ_commit_valid && enc_integ_commit_ready) begin
        current_page = page_of[int'(enc_integ_commit.page)];
        $fdisplay(log_file, "H %0d %0d %032x %0d %016x", current_page, enc_integ_commit.frame,
                  enc_integ_commit.entry, enc_integ_poison.mask_valid, enc_integ_poison.mask);
        if (enc_integ_commit.entry.mode == MODE_ZERO) begin
          page_done_cycle[current_page] = cycle;
          pages_done <= pages_done + 1;
        end
      end
      if (enc_integ_chunk_valid && enc_integ_chunk_ready) begin
        $fdisplay(log_file, "B %0d %0d %0d %0d %032x", current_page, enc_integ_chunk.count,
                  enc_integ_chunk.chunk_last, enc_integ_chunk.page_last, enc_integ_chunk.data);
        if (enc_integ_chunk.page_last) begin
          page_done_cycle[current_page] = cycle;
          pages_done <= pages_done + 1;
        end
      end
      if (enc_pbuf_withdraw_valid && enc_pbuf_withdraw_ready) begin
        $fdisplay(log_file, "W %0d %0d", page_of[int'(enc_pbuf_withdraw_job.page)],
                  enc_pbuf_withdraw_job.frame);
        pages_done <= pages_done + 1;
      end
    end
  end

  // Nothing is accepted or offered while the unit is in reset
  always @(posedge clk) begin
    if ((cycle > 0) && !rst_n && (lzc_enc_job_ready || lzc_enc_beat_ready || enc_alloc_req_valid ||
                   alloc_enc_grant_ready || enc_pbuf_withdraw_valid || enc_integ_commit_valid ||
                   enc_integ_chunk_valid)) begin
      $display("tb_enc: FAIL handshake active during reset at cycle %0d", cycle);
      errors++;
    end
  end

  // Watchdog
  always @(posedge clk) begin
    phase_cycle <= phase_active ? phase_cycle + 1 : 0;
    if (phase_cycle > PHASE_CYCLE_LIMIT) begin
      $display("tb_enc: FAIL watchdog expired in phase starting at page %0d", phase_first);
      $fatal(1);
    end
  end

  // Phase sequence
  task automatic apply_reset(int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  initial begin
    $readmemh("beats.hex", beat_mem);
    $readmemh("pages.hex", page_mem);
    $readmemh("poison.hex", poison_mem);
    $readmemh("phases.hex", phase_mem);
    $readmemh("select.hex", select_mem);
    $readmemh("hist.hex", hist_mem);
    $readmemh("hist_totals.hex", hist_totals_mem);
    for (int index = 0; index < PAGES; index++) begin
      page_of[int'(page_mem[index][27:0])] = index;
    end
    log_file = $fopen("out.log", "w");
    csr_mu_blk = 16'h0140;
    csr_mu_huff = 16'h0100;
    csr_phi = 16'h0040;
    csr_seg_log2 = 2'd2;
    csr_deflate_enable = 1'b0;
    repeat (3) @(posedge clk);
    apply_reset(4);
    for (int phase = 0; phase < PHASES; phase++) begin
      logic [103:0] entry;
      int reset_after;
      entry = phase_mem[phase];
      csr_mu_blk = entry[100:85];
      csr_mu_huff = entry[84:69];
      csr_phi = entry[68:53];
      csr_seg_log2 = entry[52:51];
      csr_deflate_enable = entry[50];
      traffic = int'(entry[49:48]);
      reset_after = int'(entry[47:32]);
      phase_first = int'(entry[31:16]);
      phase_count = int'(entry[15:0]);
      pages_done = 0;
      $fdisplay(log_file, "P %0d %0d %0d %0d", phase, phase_first, phase_count, traffic);
      @(negedge clk);
      phase_active = 1'b1;
      if (!rst_n) begin
        // The first page is offered while reset is still asserted
        repeat (2) @(posedge clk);
        @(negedge clk);
        rst_n = 1'b1;
      end
      if (traffic == TRAFFIC_RESET) begin
        repeat (reset_after) @(posedge clk);
        $fdisplay(log_file, "R %0d", cycle);
        rst_n <= 1'b0;
        @(posedge clk);
        phase_active = 1'b0;
        repeat (3) @(posedge clk);
      end else begin
        while (pages_done < phase_count) @(posedge clk);
        repeat (20) @(posedge clk);
        @(negedge clk);
        phase_active = 1'b0;
        if (traffic == TRAFFIC_BURST) begin
          report_throughput(phase);
        end
      end
    end
    $fdisplay(log_file, "E %0d", errors);
    $fclose(log_file);
    wait (select_done);
    if (errors != 0) begin
      $display("tb_enc: FAIL %0d errors", errors);
      $fatal(1);
    end
    $display("tb_enc: simulation finished after %0d cycles", cycle);
    $finish;
  end

  task automatic report_throughput(int phase);
    real input_rate;
    real output_rate;
    real latency;
    int  last;
    last = phase_first + phase_count - 1;
    input_rate = real'(page_start_cycle[last] - page_start_cycle[phase_first]) /
        real'(phase_count - 1);
    output_rate = real'(page_done_cycle[last] - page_done_cycle[phase_first]) /
        real'(phase_count - 1);
    latency = 0;
    for (int index = phase_first; index <= last; index++) begin
      latency += real'(page_done_cycle[index] - page_end_cycle[index]) / real'(phase_count);
    end
    $fdisplay(log_file, "T %0d %0.2f %0.2f %0.1f", phase, input_rate, output_rate, latency);
  endtask

  // Stand-alone stage 2 against the mode rule, Deflate branch included
  logic select_valid;
  logic select_ready;
  logic [12:0] select_size_4k;
  chunk_len_t [3:0] select_size_1k;
  deflate_sizes_t select_deflate;
  logic [15:0] select_mu_blk;
  logic [15:0] select_mu_huff;
  logic [15:0] select_phi;
  logic [1:0] select_seg_log2;
  logic select_deflate_enable;
  logic select_req_valid;
  slab_req_t select_req;
  logic select_grant_valid;
  logic select_grant_ready;
  slab_grant_t select_grant;
  logic select_withdraw_valid;
  evict_job_t select_withdraw_job;
  logic select_done_valid;
  page_choice_t select_choice;
  logic select_done = 1'b0;

  logic select_rst_n = 1'b0;

  rga_enc_select select_check (
      .clk                    (clk),
      .rst_n                  (select_rst_n),
      .top_select_valid       (select_valid),
      .top_select_ready       (select_ready),
      .top_select_job         ('0),
      .top_select_zero        (1'b0),
      .top_select_poison      ('0),
      .top_select_size_4k     (select_size_4k),
      .top_select_size_1k     (select_size_1k),
      .deflate_select_sizes   (select_deflate),
      .csr_enc_mu_blk         (select_mu_blk),
      .csr_enc_mu_huff        (select_mu_huff),
      .csr_enc_phi            (select_phi),
      .csr_enc_seg_log2       (select_seg_log2),
      .csr_enc_deflate_enable (select_deflate_enable),
      .enc_alloc_req_valid    (select_req_valid),
      .enc_alloc_req_ready    (1'b1),
      .enc_alloc_req          (select_req),
      .alloc_enc_grant_valid  (select_grant_valid),
      .alloc_enc_grant_ready  (select_grant_ready),
      .alloc_enc_grant        (select_grant),
      .enc_pbuf_withdraw_valid(select_withdraw_valid),
      .enc_pbuf_withdraw_ready(1'b1),
      .enc_pbuf_withdraw_job  (select_withdraw_job),
      .select_top_valid       (select_done_valid),
      .select_top_choice      (select_choice)
  );

  assign select_grant_valid = 1'b1;
  assign select_grant = '{
          granted: 1'b1,
          sub: '0,
          start_stripe: '0,
          slab_class: select_req.slab_class
      };

  initial begin
    int mismatches = 0;
    select_valid = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    select_rst_n = 1'b1;
    for (int index = 0; index < SELECT_VECTORS; index++) begin
      logic [247:0] vector;
      logic [ 63:0] expected;
      logic [ 63:0] actual;
      vector = select_mem[index];
      {select_size_4k, select_size_1k, select_deflate.size_4k, select_deflate.size_1k,
       select_deflate.valid, select_mu_blk, select_mu_huff, select_phi, select_seg_log2,
       select_deflate_enable} = vector[245:64];
      expected = vector[63:0];
      @(negedge clk);
      select_valid = 1'b1;
      @(negedge clk);
      select_valid = 1'b0;
      while (!select_done_valid) @(negedge clk);
      actual = {
        select_choice.mode,
        select_choice.seg_log2,
        select_choice.slab_class,
        select_choice.chunk_len
      };
      if ((actual != expected) || select_choice.drop) begin
        mismatches++;
        if (mismatches <= 5) begin
          $display("tb_enc: select vector %0d expected %016x got %016x", index, expected, actual);
        end
      end
    end
    $display("tb_enc: stage 2 mode rule, %0d vectors, %0d mismatches", SELECT_VECTORS, mismatches);
    errors += mismatches;
    select_done = 1'b1;
  end

endmodule
