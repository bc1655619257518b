// Read-tag reuse, init against half-accepted writes, poison during a flush

// Page-buffer hits use few IDs and few open reads, so the host hands the
// same read tags out again within a few cycles
localparam int unsigned TAG_REUSE_IDS = 4;
localparam int unsigned TAG_REUSE_MIN_HITS = 3000;
localparam int unsigned TAG_REUSE_HITS_OPEN = 6;
localparam int unsigned TAG_REUSE_SLOW_LINES = 600;
localparam int unsigned TAG_REUSE_SLOW_OPEN = 24;
localparam int unsigned TAG_REUSE_LATENCY = 300;
localparam int unsigned TAG_REUSE_ROUNDS = 4;
localparam longint unsigned TAG_REUSE_COLD_FIRST = 1024;

// Cycles an init may take from its CMD write to BUSY clear, with a write
// half accepted when it starts. An idle init of the test capacity takes
// far less (the test prints it).
localparam longint unsigned INIT_HALF_WRITE_BUDGET = 20000;

// How long the other half of the write is held after the CMD write
localparam int unsigned INIT_HALF_WRITE_HOLD = 200;

longint unsigned tag_reuse_hits_issued;
longint unsigned tag_reuse_hits_fast;
longint unsigned tag_reuse_slow_issued;
bit tag_reuse_stop;
bit tag_reuse_writes_done;
bit tag_reuse_slow_done;
bit tag_reuse_hits_done;

function automatic longint unsigned map_stripe_writes_total();
  longint unsigned total;
  total = 0;
  for (int s = 0; s < N_SUB; s++) total += map_stripe_writes[s];
  return total;
endfunction

// Reads of the resident pages on IDs 0 to 3, at most six open, until the
// test stops them. A read faster than L cannot have reached DRAM and
// counts as a hit. Every page gets a whole-line rewrite now and then (zeros
// on the zero pages), which keeps its frame dirty through flushes and
// invalidates.
task automatic tag_reuse_hits(longint unsigned pages[$], bit zero_page[$]);
  rga_read_txn open_reads[$];
  longint unsigned page;
  line_data_t data;
  int unsigned i;
  i = 0;
  while (!tag_reuse_stop || i < TAG_REUSE_MIN_HITS) begin
    forever begin
      for (int k = open_reads.size() - 1; k >= 0; k--) begin
        if (open_reads[k].done) begin
          if (open_reads[k].r_cycle - open_reads[k].ar_cycle < longint'(LATENCY)) begin
            tag_reuse_hits_fast++;
          end
          open_reads.delete(k);
        end
      end
      if (open_reads.size() < TAG_REUSE_HITS_OPEN) break;
      @(posedge clk);
    end
    page = pages[i%pages.size()];
    open_reads.push_back(
        u_axi.read(line_addr(page, $urandom_range(LINES_PER_PAGE - 1)), axi_id_t'(i % TAG_REUSE_IDS)
        ));
    tag_reuse_hits_issued++;
    if (i % 16 == 15) begin
      page = pages[(i/16)%pages.size()];
      data = zero_page[(i/16)%pages.size()] ? '0 : content_line(KIND_RANDOM, 4000 + i, 0);
      void'(u_axi.write(
          line_addr(page, $urandom_range(LINES_PER_PAGE - 1)), axi_id_t'(8), data, '1
      ));
    end
    i++;
  end
  foreach (open_reads[k]) begin
    while (!open_reads[k].done) @(posedge clk);
    if (open_reads[k].r_cycle - open_reads[k].ar_cycle < longint'(LATENCY)) tag_reuse_hits_fast++;
  end
  tag_reuse_hits_done = 1'b1;
endtask

// Reads of pages spread over the capacity, four pages apart, so each needs
// a map line that is not cached unless an earlier pass brought it in.
// They run until the test stops them.
task automatic tag_reuse_slow();
  rga_read_txn open_reads[$];
  longint unsigned page;
  int unsigned j;
  j = 0;
  while (!tag_reuse_stop) begin
    while (open_reads.size() != 0 && open_reads[0].done) void'(open_reads.pop_front());
    if (open_reads.size() >= TAG_REUSE_SLOW_OPEN) begin
      @(posedge clk);
      continue;
    end
    page = TAG_REUSE_COLD_FIRST + MAP_ENTRIES_PER_STRIPE * (j % TAG_REUSE_SLOW_LINES);
    open_reads.push_back(u_axi.read(line_addr(page, j % LINES_PER_PAGE), axi_id_t'(16 + j % 32)));
    tag_reuse_slow_issued++;
    j++;
  end
  tag_reuse_slow_done = 1'b1;
endtask

// Fresh pages past the frame count, so evictions and their commits run
// throughout
task automatic tag_reuse_writes(longint unsigned first, longint unsigned count);
  for (longint unsigned page = first; page < first + count; page++) begin
    write_page(page, content_e'(1 + page % (CONTENT_KINDS - 1)), 4100 + page);
    while (u_axi.requests.writes_pending > 64) @(posedge clk);
  end
  tag_reuse_writes_done = 1'b1;
endtask

// Every line of the resident pages written whole, so their frames are
// whole and dirty before an invalidate. The writes share one ID, so the
// last B means all are in.
task automatic tag_reuse_refill(longint unsigned pages[$], bit zero_page[$], int unsigned seed);
  rga_write_txn last;
  line_data_t   data;
  foreach (pages[p]) begin
    for (int line = 0; line < LINES_PER_PAGE; line++) begin
      data = zero_page[p] ? '0 : content_line(KIND_RANDOM, seed + p, line);
      last = u_axi.write(line_addr(pages[p], line), axi_id_t'(9), data, '1);
    end
  end
  u_axi.wait_write(last);
endtask

// Rounds of flush, invalidate, zero-range of the zero pages and invalidate
// while the resident pages are read. The pages are written whole before
// each invalidate, which then drops their map lines while their frames
// stay, so the next hits complete long before their map resolutions
// return from a slow stripe port.
task automatic top_read_tag_reuse();
  longint unsigned hit_pages[$];
  bit zero_page[$];
  longint unsigned zero_first;
  longint unsigned write_first;
  longint unsigned write_count;
  longint unsigned hits_before;
  longint unsigned start;
  zero_first  = 44;
  write_first = 100;
  write_count = 2 * CFG.frames;
  hit_pages   = '{40, 41, 44, 45};
  zero_page   = '{1'b0, 1'b0, 1'b1, 1'b1};
  if (host_pages < TAG_REUSE_COLD_FIRST + MAP_ENTRIES_PER_STRIPE * TAG_REUSE_SLOW_LINES) begin
    fail($sformatf("%0d pages configured, too few for the cold map lines", host_pages));
    return;
  end
  write_page(40, KIND_WORDS, 4040);
  write_page(41, KIND_QUARTER_SELF, 4041);
  write_page(44, KIND_ZERO, 0);
  write_page(45, KIND_ZERO, 0);
  u_axi.wait_all();
  start = cycle;
  tag_reuse_hits_issued = 0;
  tag_reuse_hits_fast = 0;
  tag_reuse_slow_issued = 0;
  tag_reuse_stop = 1'b0;
  tag_reuse_writes_done = 1'b0;
  tag_reuse_slow_done = 1'b0;
  tag_reuse_hits_done = 1'b0;
  ddr_post_all(DDR_LATENCY, TAG_REUSE_LATENCY);
  ddr_post_all(DDR_READY, 50);
  fork
    tag_reuse_hits(hit_pages, zero_page);
    tag_reuse_slow();
    tag_reuse_writes(write_first, write_count);
  join_none

  while (tag_reuse_hits_issued < TAG_REUSE_MIN_HITS / 4) @(posedge clk);
  for (int round = 0; round < TAG_REUSE_ROUNDS; round++) begin
    hits_before = tag_reuse_hits_issued;
    run_command(CMD_FLUSH, "flush under read-tag reuse");
    tag_reuse_refill(hit_pages, zero_page, 4400 + 8 * round);
    run_command(CMD_INVALIDATE, "invalidate under read-tag reuse");
    reg_write(REG_ZERO_START, 32'(zero_first));
    reg_write(REG_ZERO_COUNT, 32'd2);
    run_command(CMD_ZERO_RANGE, "zero-range under read-tag reuse");
    tag_reuse_refill(hit_pages, zero_page, 4404 + 8 * round);
    run_command(CMD_INVALIDATE, "second invalidate under read-tag reuse");
    repeat (2000) @(posedge clk);
    $display("tag reuse: round %0d done at cycle %0d, %0d hit reads during it", round, cycle,
             tag_reuse_hits_issued - hits_before);
    if (tag_reuse_hits_issued == hits_before)
      fail("no read of a resident page during the barriers");
  end
  tag_reuse_stop = 1'b1;
  while (!(tag_reuse_hits_done && tag_reuse_slow_done && tag_reuse_writes_done)) @(posedge clk);
  u_axi.wait_all();
  ddr_post_all(DDR_LATENCY, LATENCY);
  ddr_post_all(DDR_READY, 100);
  $display(
      "figure: read tag reuse: %0d resident-page reads, %0d under L, %0d map-miss reads, %0d pages written, %0d cycles",
      tag_reuse_hits_issued, tag_reuse_hits_fast, tag_reuse_slow_issued, write_count,
      cycle - start);
  if (tag_reuse_hits_fast < tag_reuse_hits_issued / 4) begin
    fail($sformatf(
         "only %0d of %0d reads of resident pages were page-buffer hits",
         tag_reuse_hits_fast,
         tag_reuse_hits_issued
         ));
  end
  read_pages(40, 2);
  read_pages(44, 2);
  sample_pages(write_first, write_count);
endtask

// Init start and end. Init raises INIT_DONE, not CMD_DONE, so the
// command tests' own end check does not apply.
task automatic start_init(output logic refused);
  reg_write(REG_INT_STATUS, 32'd1 << INT_INIT_DONE);
  u_apb.write(REG_CMD, 32'd1 << CMD_INIT, refused);
endtask

task automatic finish_init(longint unsigned start, string what);
  logic [31:0] status;
  logic [31:0] raw_events;
  do begin
    repeat (16) @(posedge clk);
    reg_read(REG_CMD_STATUS, status);
  end while (status[0] && cycle - start < INIT_HALF_WRITE_BUDGET);
  if (status[0]) begin
    fail($sformatf("%s: still busy %0d cycles after the CMD write", what, cycle - start));
    return;
  end
  if (status[7:4] != 4'(1 << CMD_INIT))
    fail($sformatf("%s: CMD_STATUS.LAST reads %h", what, status[7:4]));
  reg_read(REG_INT_RAW, raw_events);
  if (!raw_events[INT_INIT_DONE]) fail($sformatf("%s: no INIT_DONE event", what));
  reg_write(REG_INT_STATUS, 32'd1 << INT_INIT_DONE);
endtask

// One write with only its AW (or only its W) accepted when init starts.
// Init must finish within its budget, the write must get its B before
// init finishes, because the Interface chapter lets no request overlap an
// init, and every line must read zero afterwards.
task automatic init_half_write(bit aw_first, longint unsigned page);
  rga_write_txn txn;
  logic refused;
  longint unsigned command_cycle;
  longint unsigned done_cycle;
  longint done_host_cycle;
  string what;
  what = aw_first ? "AW accepted, W held" : "W accepted, AW held";
  if (aw_first) u_axi.w_valid_percent = 0;
  else u_axi.aw_valid_percent = 0;
  txn = u_axi.write(line_addr(page, 5), random_id(), content_line(KIND_RANDOM, 4200 + page, 5), '1);
  command_cycle = cycle;
  while ((aw_first ? txn.aw_cycle : txn.w_cycle) < 0 && cycle - command_cycle < 1000) begin
    @(posedge clk);
  end
  if ((aw_first ? txn.aw_cycle : txn.w_cycle) < 0) begin
    fail($sformatf("%s: the first half was not accepted within 1000 cycles", what));
  end

  start_init(refused);
  command_cycle = cycle;
  if (refused) fail($sformatf("%s: init refused", what));
  repeat (INIT_HALF_WRITE_HOLD) @(posedge clk);
  u_axi.w_valid_percent  = 100;
  u_axi.aw_valid_percent = 100;
  if (!refused) finish_init(command_cycle, $sformatf("init with %s", what));
  done_cycle = cycle;
  done_host_cycle = longint'(u_axi.cycle);
  $display("init: %s: init done within %0d cycles of its CMD write, B %s", what,
           done_cycle - command_cycle, txn.done ? $sformatf("at cycle %0d", txn.b_cycle)
           : "still open");
  if (!txn.done) begin
    fail($sformatf(
         "%s: write still open %0d cycles after the CMD write", what, cycle - command_cycle));
    u_axi.report_open();
    $display("FAIL: stopped");
    $fatal(1);
  end
  if (txn.b_cycle > done_host_cycle) begin
    fail($sformatf(
         "%s: B at cycle %0d, after init was seen done at %0d", what, txn.b_cycle, done_host_cycle
         ));
  end
  model.clear_all();
  model.init_done = 1'b1;
  read_pages(page, 1);
endtask

// A hung init ends the run, so +INIT_W_FIRST runs the held-AW case first
task automatic top_init_half_write();
  logic refused;
  bit w_first;
  longint unsigned start;
  write_page(2, KIND_WORDS, 4202);
  write_page(3, KIND_RANDOM, 4203);
  u_axi.wait_all();

  // Reference: an init with the port quiet
  start_init(refused);
  start = cycle;
  if (refused) fail("idle init refused");
  else finish_init(start, "idle init");
  $display("init: idle init done within %0d cycles of its CMD write (budget %0d)", cycle - start,
           INIT_HALF_WRITE_BUDGET);
  model.clear_all();
  model.init_done = 1'b1;

  w_first = $test$plusargs("INIT_W_FIRST");
  write_page(2, KIND_WORDS, 4212);
  u_axi.wait_all();
  init_half_write(!w_first, 2);
  write_page(3, KIND_WORDS, 4213);
  u_axi.wait_all();
  init_half_write(w_first, 3);
  read_pages(2, 2);
endtask

// Two LZ4 pages meet two failed devices on every data stripe while a flush
// runs, so a read of each fails its retry and raises a poison request:
// page A's read is issued with the flush and must fail before the flush
// ends, page B's once the flush writes its first map-table stripe. Both
// entries must end poisoned, every read of them must return SLVERR, and
// the flush must complete.
task automatic top_poison_during_flush();
  longint unsigned victims[2];
  map_entry_t entries[2];
  rga_read_txn first_reads[2];
  rga_read_txn reads[2][$];
  logic [31:0] poisoned_before;
  logic [31:0] poisoned_after;
  logic [31:0] uncorrectable_before;
  logic [31:0] uncorrectable_after;
  logic refused;
  longint unsigned map_writes_before;
  longint unsigned flush_cycle;
  longint unsigned done_cycle;
  longint flush_host_cycle;
  longint done_host_cycle;
  longint unsigned start;
  int unsigned slverr;
  victims = '{1, 5};
  for (longint unsigned page = 0; page < 8; page++) write_page(page, KIND_WORDS, 4300 + page);
  drain();
  foreach (victims[v]) begin
    entries[v] = entry_of(victims[v]);
    if (!(entries[v].mode inside {MODE_LZ4_1K, MODE_LZ4_4K})) begin
      fail($sformatf("page %0d stored as %s, expected LZ4", victims[v], mode_name(entries[v].mode)
           ));
    end
    void'(u_axi.read(line_addr(victims[v], 63), random_id()));
  end
  u_axi.wait_all();

  // Every frame dirty, so the flush has a frame phase to run through
  for (longint unsigned page = 16; page < 16 + CFG.frames; page++) begin
    write_page(page, KIND_WORDS, 4300 + page);
  end
  u_axi.wait_all();
  reg_read(REG_ERR_POISONED, poisoned_before);
  reg_read(REG_ERR_UNCORRECTABLE, uncorrectable_before);

  faults_injected = 1'b1;
  foreach (victims[v]) begin
    model.poison_allowed[victims[v]] = 1'b1;
    model.touched[victims[v]] = 1'b1;
    fault_page_data(victims[v], device_pattern(2) | device_pattern(7));
  end
  @(posedge clk);
  map_writes_before = map_stripe_writes_total();
  start_command(CMD_FLUSH, refused);
  flush_cycle = cycle;
  flush_host_cycle = longint'(u_axi.cycle);
  if (refused) fail("flush refused");
  first_reads[0] = u_axi.read(line_addr(victims[0], 40), random_id());

  // Page B once the flush writes its first map-table stripe
  start = cycle;
  while (map_stripe_writes_total() == map_writes_before && cycle - start < COMMAND_CYCLES) begin
    @(posedge clk);
  end
  $display("poison during flush: first map-table write %0d cycles after the CMD write",
           cycle - flush_cycle);
  first_reads[1] = u_axi.read(line_addr(victims[1], 40), random_id());
  if (!refused) finish_command(CMD_FLUSH, COMMAND_CYCLES, "flush with poison requests");
  done_cycle = cycle;
  done_host_cycle = longint'(u_axi.cycle);
  u_axi.wait_all();
  $display("poison during flush: flush seen done %0d cycles after its CMD write",
           done_cycle - flush_cycle);
  foreach (victims[v]) begin
    $display("poison during flush: page %0d line 40 RESP %0d, %0d cycles after the CMD write",
             victims[v], first_reads[v].resp, first_reads[v].r_cycle - flush_host_cycle);
    if (first_reads[v].resp != RESP_SLVERR) begin
      fail($sformatf("page %0d: read under two failed devices not answered with SLVERR", victims[v]
           ));
    end
  end
  if (first_reads[0].r_cycle > done_host_cycle) begin
    fail("page A's read failed after the flush ended, so its poison request missed the flush");
  end

  // Every line while the faults stay
  foreach (victims[v]) begin
    for (int line = 0; line < LINES_PER_PAGE; line++) begin
      reads[v].push_back(u_axi.read(line_addr(victims[v], line), random_id()));
    end
  end
  u_axi.wait_all();
  foreach (victims[v]) begin
    slverr = 0;
    foreach (reads[v][i]) if (reads[v][i].resp == RESP_SLVERR) slverr++;
    $display("poison during flush: page %0d, %0d of 64 reads SLVERR with the faults on",
             victims[v], slverr);
    if (slverr != LINES_PER_PAGE) begin
      fail($sformatf(
           "page %0d: %0d of 64 reads under two failed devices returned SLVERR", victims[v], slverr
           ));
    end
  end
  ddr_post_all(DDR_CLEAR_FAULTS);
  @(posedge clk);
  wait_idle();
  reg_read(REG_ERR_POISONED, poisoned_after);
  reg_read(REG_ERR_UNCORRECTABLE, uncorrectable_after);
  $display("poison during flush: ERR_UNCORRECTABLE +%0d, ERR_POISONED +%0d",
           uncorrectable_after - uncorrectable_before, poisoned_after - poisoned_before);
  if (uncorrectable_after - uncorrectable_before < 2) fail("fewer than two uncorrectable segments");
  if (poisoned_after - poisoned_before != 2) begin
    fail($sformatf(
         "ERR_POISONED moved by %0d, two pages were poisoned", poisoned_after - poisoned_before));
  end
  check_committed(16, CFG.frames, "after the flush with poison requests");

  // Faults gone: the entries, not the faults, must poison every line
  foreach (victims[v]) read_all_lines(victims[v], 1'b1, "faults cleared", slverr);
  run_command(CMD_FLUSH, "flush after the poison requests");
  wait_idle();
  foreach (victims[v]) begin
    entries[v] = entry_of(victims[v]);
    if (!entries[v].poison) begin
      fail($sformatf("page %0d: entry reached DRAM without poison", victims[v]));
    end
  end
  drain();
  foreach (victims[v]) read_all_lines(victims[v], 1'b1, "after a drain", slverr);
  read_pages(16, CFG.frames);
endtask
