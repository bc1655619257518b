// Flush, invalidate and the other commands

// Commands with traffic, and the refusal rules of CMD
task automatic top_commands();
  logic slverr;
  logic [31:0] status;
  u_apb.write(REG_CMD, 32'h3, slverr);
  if (!slverr) fail("CMD with two bits not refused");
  reg_write(REG_ZERO_START, 32'(host_pages - 2));
  reg_write(REG_ZERO_COUNT, 32'd4);
  u_apb.write(REG_CMD, 32'd1 << CMD_ZERO_RANGE, slverr);
  if (!slverr) fail("zero-range past HOST_PAGES not refused");
  for (int page = 0; page < 2 * CFG.frames; page++) write_page(page, KIND_WORDS, page);
  reg_write(REG_CMD, 32'd1 << CMD_FLUSH);
  reg_read(REG_CMD_STATUS, status);
  if (status[0]) begin
    u_apb.write(REG_CMD, 32'd1 << CMD_INVALIDATE, slverr);
    if (!slverr) fail("CMD while busy not refused");
  end
  fork
    link_traffic(2000, 60, 0, 2 * CFG.frames, 100, 64, 5);
  join_none
  command(CMD_INVALIDATE);
  command(CMD_FLUSH);
  wait fork;
  u_axi.wait_all();
  read_pages(0, 2 * CFG.frames);
endtask

// Command tests. A command is started without waiting, so tests can act
// while it runs, and its end is checked against the Commands section.
task automatic start_command(int unsigned bit_index, output logic refused);
  reg_write(REG_INT_STATUS, 32'd1 << INT_CMD_DONE);
  u_apb.write(REG_CMD, 32'd1 << bit_index, refused);
endtask

function automatic logic [11:0] stat_offset(rga_mode_e mode, logic [11:0] field);
  /*verilator no_inline_task*/
  return REG_STAT_BASE + STAT_STRIDE * 12'(mode) + field;
endfunction

// One line read alone: whether it fetched a map-table stripe and a slab
// stripe, and whether STAT_READS of the page's mode counted it
task automatic probe_read(longint unsigned page, int unsigned line, output bit map_read,
                          output bit data_read, output bit counted);
  rga_mode_e mode;
  logic [31:0] reads_before;
  logic [31:0] reads_after;
  longint unsigned map_before;
  longint unsigned data_before;
  longint cycles;
  mode = entry_of(page).mode;
  reg_read(stat_offset(mode, STAT_READS_LO), reads_before);
  map_before  = stripe_reads_total(1'b1);
  data_before = stripe_reads_total(1'b0);
  timed_read(page, line, cycles);
  repeat (4) @(posedge clk);
  map_read  = stripe_reads_total(1'b1) != map_before;
  data_read = stripe_reads_total(1'b0) != data_before;
  reg_read(stat_offset(mode, STAT_READS_LO), reads_after);
  counted = (reads_after == reads_before + 1);
endtask

// Every page written has a committed entry in the snooped map table
task automatic check_committed(longint unsigned first, longint unsigned count, string what);
  int unsigned missing;
  missing = 0;
  for (longint unsigned page = first; page < first + count; page++) begin
    if (entry_of(page).mode == MODE_ZERO) begin
      missing++;
      if (missing <= 4) fail($sformatf("%s: page %0d has no entry in DRAM", what, page));
    end
  end
  if (missing != 0)
    fail($sformatf("%s: %0d of %0d pages have no entry in DRAM", what, missing, count));
endtask

// Flush twice and invalidate on an idle block. Afterwards no frame and no
// map line holds a page, which the registers, the statistics and reads
// that must reach DRAM show.
task automatic top_flush_invalidate_idle();
  longint unsigned pages;
  longint unsigned stat_total;
  logic [31:0] value;
  bit map_read;
  bit data_read;
  bit counted;
  pages = CFG.frames;
  for (longint unsigned page = 0; page < pages; page++) begin
    write_page(page, content_e'(1 + page % (CONTENT_KINDS - 1)), 900 + page);
  end
  wait_idle();
  run_command(CMD_FLUSH, "first flush");
  wait_idle();
  check_committed(0, pages, "after one flush");
  run_command(CMD_FLUSH, "second flush");
  wait_idle();
  run_command(CMD_INVALIDATE, "invalidate");
  wait_idle();

  reg_read(REG_FREE_FRAMES, value);
  if (value != CFG.frames) begin
    fail($sformatf("%0d of %0d frames free after flush and invalidate", value, CFG.frames));
  end
  stat_total = 0;
  for (int m = 0; m < 6; m++) begin
    reg_read(stat_offset(rga_mode_e'(m), 12'h000), value);
    stat_total += value;
    if (m == 0 && value != host_pages - pages) begin
      fail($sformatf("STAT_PAGES[0] reads %0d, expected %0d", value, host_pages - pages));
    end
  end
  if (stat_total != host_pages) fail($sformatf("STAT_PAGES sum to %0d", stat_total));

  for (longint unsigned page = 0; page < pages; page++) begin
    probe_read(page, page % LINES_PER_PAGE, map_read, data_read, counted);
    if (!data_read) fail($sformatf("page %0d was read without a slab stripe", page));
    if (page % MAP_ENTRIES_PER_STRIPE == 0 && !map_read) begin
      fail($sformatf("page %0d was read without a map-table stripe", page));
    end
    if (!counted) fail($sformatf("STAT_READS did not count the read of page %0d", page));
  end
  read_pages(0, pages);
endtask

// Flush while link traffic runs on other pages. Two flushes must leave
// every page that was dirty before the first with an entry in DRAM.
task automatic top_flush_under_traffic();
  longint unsigned pages;
  pages = CFG.frames / 2;
  for (longint unsigned page = 0; page < pages; page++) write_page(page, KIND_WORDS, 950 + page);
  u_axi.wait_all();
  fork
    link_traffic(3000, 50, CFG.frames, 2 * CFG.frames, 80, 64, 5);
  join_none
  repeat (200) @(posedge clk);
  run_command(CMD_FLUSH, "first flush under traffic");
  run_command(CMD_FLUSH, "second flush under traffic");
  check_committed(0, pages, "after two flushes under traffic");
  run_command(CMD_INVALIDATE, "invalidate under traffic");
  wait fork;
  u_axi.wait_all();
  read_pages(0, pages);
  sample_pages(CFG.frames, 2 * CFG.frames);
endtask

// Writes that land while a flush runs, one page rewritten all along. The
// flush must end although that page keeps getting dirty. The flag that
// stops the rewrites is a module variable, because Verilator gives a
// join_none process its own copy of the automatic variables it reads.
bit hammer_on = 1'b0;

task automatic top_flush_write_mid();
  logic refused;
  for (int page = 0; page < CFG.frames; page++) write_page(page, KIND_WORDS, 1000 + page);
  u_axi.wait_all();
  start_command(CMD_FLUSH, refused);
  if (refused) fail("flush refused");
  for (int page = 0; page < CFG.frames; page++) begin
    void'(u_axi.write(
        line_addr(
            page, page % LINES_PER_PAGE
        ),
        random_id(),
        content_line(
            KIND_RANDOM, 1100 + page, 0
        ),
        {
          $urandom(), $urandom()
        }
    ));
  end
  hammer_on = 1'b1;
  fork
    for (int i = 0; hammer_on; i++) begin
      void'(u_axi.write(line_addr(0, 5), random_id(), content_line(KIND_RANDOM, 1200 + i, 0), '1));
      repeat (8) @(posedge clk);
    end
  join_none
  if (!refused) finish_command(CMD_FLUSH, COMMAND_CYCLES, "flush with writes landing");
  hammer_on = 1'b0;
  wait fork;
  u_axi.wait_all();
  flush_and_invalidate();
  read_pages(0, CFG.frames);
endtask

// Flush started while evictions and fills are in flight
task automatic top_flush_evict_fill();
  longint unsigned pages;
  pages = 2 * CFG.frames;
  store_pages(0, 8, KIND_WORDS);
  for (int page = 0; page < 8; page++) begin
    void'(u_axi.write(
        line_addr(
            page, 3
        ),
        random_id(),
        content_line(
            KIND_RANDOM, 1300 + page, 0
        ),
        64'h0000_ffff_0000_ffff
    ));
  end
  for (longint unsigned page = 8; page < 8 + pages; page++) begin
    write_page(page, content_e'(1 + page % (CONTENT_KINDS - 1)), 1400 + page);
  end
  repeat (300) @(posedge clk);
  run_command(CMD_FLUSH, "flush with evictions and fills");

  // Writes still waiting for a frame at the first flush were placed after
  // it, so they need a flush of their own and one for its map lines
  u_axi.wait_all();
  run_command(CMD_FLUSH, "second flush");
  wait_idle();
  run_command(CMD_FLUSH, "third flush");
  wait_idle();
  check_committed(0, 8 + pages, "after flushes with evictions and fills");
  run_command(CMD_INVALIDATE, "invalidate");
  read_pages(0, 8 + pages);
endtask

// Zero-range written while a flush runs is refused, and the pages keep
// their data. If the flush was already over, the zero-range runs.
task automatic top_zero_range_during_flush();
  logic refused;
  logic [31:0] status;
  for (int page = 0; page < 2 * CFG.frames; page++) write_page(page, KIND_WORDS, 1500 + page);
  u_axi.wait_all();
  reg_write(REG_ZERO_START, 32'd0);
  reg_write(REG_ZERO_COUNT, 32'(CFG.frames));
  start_command(CMD_FLUSH, refused);
  if (refused) fail("flush refused");
  u_apb.write(REG_CMD, 32'd1 << CMD_ZERO_RANGE, refused);
  reg_read(REG_CMD_STATUS, status);
  if (refused) begin
    $display("commands: zero-range refused during flush");
    if (status[7:4] != 4'(1 << CMD_FLUSH)) fail("refused zero-range changed CMD_STATUS.LAST");
    finish_command(CMD_FLUSH, COMMAND_CYCLES, "flush");
  end else begin
    $display("commands: flush was over, so zero-range ran");
    finish_command(CMD_ZERO_RANGE, COMMAND_CYCLES, "zero-range after flush");
    model.zero_pages(0, CFG.frames);
  end
  read_pages(0, 2 * CFG.frames);

  // Flush written while a zero-range runs
  reg_write(REG_ZERO_START, 32'(CFG.frames));
  reg_write(REG_ZERO_COUNT, 32'(CFG.frames));
  start_command(CMD_ZERO_RANGE, refused);
  if (refused) fail("zero-range refused");
  u_apb.write(REG_CMD, 32'd1 << CMD_FLUSH, refused);
  if (refused) begin
    $display("commands: flush refused during zero-range");
    finish_command(CMD_ZERO_RANGE, COMMAND_CYCLES, "zero-range");
  end else begin
    $display("commands: zero-range was over, so flush ran");
    finish_command(CMD_FLUSH, COMMAND_CYCLES, "flush after zero-range");
  end
  model.zero_pages(CFG.frames, CFG.frames);
  void'(u_axi.write(
      line_addr(CFG.frames + 1, 2), random_id(), content_line(KIND_RANDOM, 1600, 0), '1
  ));
  read_pages(0, 2 * CFG.frames);
endtask

// Flush with the slab areas full. Each marked frame gets one attempt, the
// withdrawn ones stay dirty, and the flush completes without them.
task automatic top_flush_slab_full();
  logic refused;
  logic [31:0] raw_events;
  logic [31:0] free_frames;
  for (int page = 0; page < 2 * CFG.frames; page++) write_page(page, KIND_RANDOM, 1700 + page);
  repeat (20000) @(posedge clk);
  start_command(CMD_FLUSH, refused);
  if (refused) fail("flush refused");
  else finish_command(CMD_FLUSH, COMMAND_CYCLES, "flush with the slab areas full");
  reg_read(REG_INT_RAW, raw_events);
  if (!raw_events[INT_CAPACITY_LOW]) fail("no capacity event with the slab areas full");
  reg_read(REG_FREE_FRAMES, free_frames);
  if (free_frames == CFG.frames) fail("every frame free although the slab areas are full");
  for (int s = 0; s < N_SUB; s++) begin
    reg_write(REG_SLAB_LIMIT + 12'(4 * s), 32'(slab_base + SLAB_STRIPES));
  end
  run_command(CMD_FLUSH, "flush after the limits were raised");
  u_axi.wait_all();
  flush_and_invalidate();
  read_pages(0, 2 * CFG.frames);
endtask

// A read that cannot be corrected, placed while a flush of every frame
// runs, so its poison request meets the flush's evictions at the hazard
// table. The entry reaches DRAM poisoned with the next flush at the latest.
task automatic top_flush_poison();
  map_entry_t entry;
  rga_read_txn reads[$];
  logic refused;
  int unsigned slverr;
  longint unsigned victim;
  victim = 1;
  for (longint unsigned page = 0; page < 4; page++) write_page(page, KIND_WORDS, 2200 + page);
  drain();
  void'(u_axi.read(line_addr(victim, 63), random_id()));
  u_axi.wait_all();
  entry = entry_of(victim);
  if (entry.mode == MODE_ZERO) fail("page of the poison request not stored");
  for (longint unsigned page = 4; page < 4 + CFG.frames; page++) begin
    write_page(page, KIND_WORDS, 2300 + page);
  end
  u_axi.wait_all();

  faults_injected = 1'b1;
  model.poison_allowed[victim] = 1'b1;
  model.touched[victim] = 1'b1;
  for (longint unsigned k = 0; k < data_stripe_count(entry); k++) begin
    ddr_post(entry.sub, DDR_FLIP, entry.start_stripe + k, 1, campaign_device_mask(2
             ) | campaign_device_mask(7));
  end
  start_command(CMD_FLUSH, refused);
  if (refused) fail("flush refused");
  for (int line = 0; line < LINES_PER_PAGE; line++) begin
    reads.push_back(u_axi.read(line_addr(victim, line), random_id()));
  end
  u_axi.wait_all();
  if (!refused) finish_command(CMD_FLUSH, COMMAND_CYCLES, "flush with a poison request");
  wait_idle();
  ddr_post_all(DDR_CLEAR_FAULTS);
  @(posedge clk);
  slverr = 0;
  foreach (reads[i]) if (reads[i].resp == RESP_SLVERR) slverr++;
  $display("commands: %0d of 64 reads of the faulted page returned SLVERR", slverr);
  if (slverr == 0) fail("two failed devices during a flush and no SLVERR");
  check_committed(4, CFG.frames, "after the flush with a poison request");

  run_command(CMD_FLUSH, "flush after the poison request");
  wait_idle();
  entry = entry_of(victim);
  if (!entry.poison) fail("the poisoned page's entry reached DRAM without poison");
  reads.delete();
  for (int line = 0; line < LINES_PER_PAGE; line++) begin
    reads.push_back(u_axi.read(line_addr(victim, line), random_id()));
  end
  u_axi.wait_all();
  slverr = 0;
  foreach (reads[i]) if (reads[i].resp == RESP_SLVERR) slverr++;
  if (entry.mode != MODE_RAW && slverr != LINES_PER_PAGE) begin
    fail($sformatf(
         "%0d of 64 lines of the poisoned %s page returned SLVERR", slverr, mode_name(entry.mode)));
  end
  read_pages(0, 4);
  read_pages(4, CFG.frames);
endtask

// Block reset with the testbench state that goes with it, ending at the
// first cycle after reset
task automatic reset_block();
  @(negedge clk);
  rst_n = 1'b0;
  master_rst_n = 1'b0;
  u_axi.drop_all();
  model.clear_all();
  model.init_done = 1'b0;
  repeat (10) @(negedge clk);
  master_rst_n = 1'b1;
  @(negedge clk);
  rst_n = 1'b1;
endtask

// Reset while flush, zero-range or invalidate runs with traffic in flight.
// No command survives, and after init every page reads as zero.
task automatic top_reset_mid_command();
  int unsigned commands[3] = '{CMD_FLUSH, CMD_ZERO_RANGE, CMD_INVALIDATE};
  logic refused;
  logic slverr;
  logic [31:0] status;
  foreach (commands[c]) begin
    for (int page = 0; page < 2 * CFG.frames; page++) write_page(page, KIND_WORDS, 1800 + page);
    fork
      link_traffic(4000, 50, 0, 2 * CFG.frames, 70, 64, 5);
    join_none
    repeat (500 + $urandom_range(500)) @(posedge clk);
    reg_write(REG_ZERO_START, 32'd0);
    reg_write(REG_ZERO_COUNT, 32'(CFG.frames));
    start_command(commands[c], refused);
    if (refused) fail($sformatf("command %0d refused", commands[c]));
    repeat ($urandom_range(40)) @(posedge clk);
    reg_read(REG_CMD_STATUS, status);
    disable fork;
    $display("reset: command %0d %s at the reset, %0d reads and %0d writes in flight", commands[c],
             status[0] ? "busy" : "done", u_axi.requests.reads_pending,
             u_axi.requests.writes_pending);
    reset_block();
    u_apb.read_now(REG_CMD_STATUS, status, slverr);
    if (slverr || status != 0) fail($sformatf("CMD_STATUS reads %h after reset", status));
    check_reset_values();
    wait_status(STATUS_READY, 1'b1, READY_CYCLES, "ready after reset");
    startup(host_pages);
    sample_pages(0, 2 * CFG.frames);
  end
endtask

// CMD written in the first cycle after reset is refused, and so are flush,
// invalidate and zero-range before the first init
task automatic top_command_first_cycle();
  int unsigned early[2] = '{CMD_FLUSH, CMD_INIT};
  int unsigned before_init[3] = '{CMD_FLUSH, CMD_INVALIDATE, CMD_ZERO_RANGE};
  logic slverr;
  logic [31:0] status;
  store_pages(0, 4, KIND_WORDS);
  foreach (early[e]) begin
    reset_block();
    u_apb.write_now(REG_CMD, 32'd1 << early[e], slverr);
    if (!slverr)
      fail($sformatf("CMD bit %0d in the first cycle after reset not refused", early[e]));
    wait_status(STATUS_READY, 1'b1, READY_CYCLES, "ready after reset");
    repeat (1000) @(posedge clk);
    reg_read(REG_STATUS, status);
    if (status[STATUS_INIT_DONE] || status[STATUS_CMD_BUSY]) begin
      fail($sformatf("STATUS reads %h after a refused command", status));
    end
    reg_read(REG_CMD_STATUS, status);
    if (status != 0) fail($sformatf("CMD_STATUS reads %h after a refused command", status));
    reg_write(REG_ZERO_START, 32'd0);
    reg_write(REG_ZERO_COUNT, 32'd1);
    foreach (before_init[b]) begin
      u_apb.write(REG_CMD, 32'd1 << before_init[b], slverr);
      if (!slverr) fail($sformatf("CMD bit %0d before the first init not refused", before_init[b]));
    end
    u_apb.write(REG_CMD, 32'd0, slverr);
    reg_read(REG_CMD_STATUS, status);
    if (status != 0) fail($sformatf("CMD_STATUS reads %h after writing zero to CMD", status));
    startup(host_pages);
    write_page(2, KIND_WORDS, 1900 + e);
    run_command(CMD_FLUSH, "flush after init");
    read_pages(0, 4);
  end
endtask
