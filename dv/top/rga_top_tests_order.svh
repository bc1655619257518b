// Ordering races at the hazard table: poison against a commit, and held reads

localparam logic [11:0] REG_ERR_POISONED = 12'h40C;

// DRAM latency of the old slab's subchannel while its read fails, long
// enough for the rewrite's commit to land between the failing read's
// acceptance and its poison request
localparam int unsigned POISON_RACE_LATENCY = 3000;

// Allowance over a read's idle bound while reads of another page are held
localparam longint HELD_MARGIN = 32;

// How long the held page stays stalled at most
localparam longint unsigned HELD_WINDOW = 8000;

bit held_round_done;
bit held_released;
int unsigned held_round_missed;

task automatic wait_writes();
  while (u_axi.requests.writes_pending != 0) @(posedge clk);
endtask

// Every line of a page read once, counted by response. A read that is not
// OKAY must carry zero data, and with expect_poison every read must be
// SLVERR.
task automatic read_all_lines(longint unsigned page, bit expect_poison, string what,
                              output int unsigned slverr);
  rga_read_txn reads[$];
  int unsigned okay;
  slverr = 0;
  okay   = 0;
  for (int line = 0; line < LINES_PER_PAGE; line++) begin
    reads.push_back(u_axi.read(line_addr(page, line), random_id()));
  end
  u_axi.wait_all();
  foreach (reads[line]) begin
    if (reads[line].resp == RESP_SLVERR) slverr++;
    if (reads[line].resp == RESP_OKAY) okay++;
    if (reads[line].resp != RESP_OKAY && reads[line].data != '0) begin
      fail(
          $sformatf(
          "%s: page %0d line %0d got RESP %0d with nonzero data", what, page, line, reads[line].resp
          ));
    end
  end
  $display("poison race: %s: page %0d, %0d of 64 lines SLVERR, %0d OKAY", what, page, slverr, okay);
  if (expect_poison && slverr != LINES_PER_PAGE) begin
    fail($sformatf(
         "%s: page %0d has %0d lines OKAY, expected SLVERR on every line (poisoned)",
         what,
         page,
         okay
         ));
  end
endtask

// A read of a stored page meets two failed devices on every data stripe
task automatic failing_read(longint unsigned page, int unsigned line, output rga_read_txn txn);
  faults_injected = 1'b1;
  fault_page_data(page, device_pattern(2) | device_pattern(7));
  @(posedge clk);
  txn = u_axi.read(line_addr(page, line), axi_id_t'(300));
endtask

// R6 of the design review. Read R of page P fails uncorrectably on P's old
// slab while P's rewrite commits a new slab, so its poison request names a
// slab the entry no longer holds and must change nothing. Then a read of
// page Q fails while Q's entry still names the failing slab, so Q must end
// poisoned.
task automatic top_poison_race();
  map_entry_t old_entry;
  map_entry_t new_entry;
  rga_read_txn failing;
  logic [31:0] poisoned_before;
  logic [31:0] poisoned_after;
  logic [31:0] uncorrectable;
  int unsigned slverr;
  longint unsigned race_page;
  longint unsigned stay_page;
  bit done_at_commit;
  race_page = 24;
  stay_page = 28;
  write_page(race_page, KIND_WORDS, 2300);
  write_page(stay_page, KIND_WORDS, 2301);
  drain();
  read_pages(race_page, 1);
  read_pages(stay_page, 1);
  reg_read(REG_ERR_POISONED, poisoned_before);

  // Moved entry: R is placed before the rewrite, and its only allowed
  // answer is SLVERR. Every later read must see the new data.
  old_entry = entry_of(race_page);
  if (old_entry.mode == MODE_ZERO) fail("race page not stored");
  ddr_post(old_entry.sub, DDR_LATENCY, POISON_RACE_LATENCY);
  model.poison_allowed[race_page] = 1'b1;
  failing_read(race_page, 40, failing);
  while (failing.ar_cycle < 0) @(posedge clk);
  model.poison_allowed.delete(race_page);
  write_page(race_page, KIND_QUARTER_SELF, 2400);
  wait_writes();
  run_command(CMD_FLUSH, "flush of the rewritten page");
  done_at_commit = failing.done;
  new_entry = entry_of(race_page);
  $display(
      "poison race: old slab sub %0d stripe %0d, new slab sub %0d stripe %0d, read %s at the commit",
      old_entry.sub, old_entry.start_stripe, new_entry.sub, new_entry.start_stripe,
      done_at_commit ? "done" : "still open");
  if (done_at_commit)
    fail("the failing read finished before the commit, so the race was not reached");
  if (new_entry.sub == old_entry.sub && new_entry.start_stripe == old_entry.start_stripe) begin
    fail("the rewrite's commit did not move the entry to a new slab");
  end
  u_axi.wait_read(failing);
  $display("poison race: failing read took %0d cycles, RESP %0d",
           failing.r_cycle - failing.ar_cycle, failing.resp);
  if (failing.resp != RESP_SLVERR) fail("read of the faulted old slab not answered with SLVERR");
  clear_faults();
  ddr_post(old_entry.sub, DDR_LATENCY, LATENCY);
  wait_idle();
  read_all_lines(race_page, 1'b0, "entry moved, idle", slverr);
  if (slverr != 0) fail("the new data of the race page reads back poisoned");
  reg_read(REG_ERR_UNCORRECTABLE, uncorrectable);
  reg_read(REG_ERR_POISONED, poisoned_after);
  $display("poison race: ERR_UNCORRECTABLE %0d, ERR_POISONED %0d after the moved entry",
           uncorrectable, poisoned_after - poisoned_before);
  if (uncorrectable == 0) fail("no uncorrectable segment counted");
  if (poisoned_after != poisoned_before) fail("a poison request for the old slab changed a page");
  drain();
  new_entry = entry_of(race_page);
  if (new_entry.poison) fail("the race page's entry reached DRAM poisoned");
  read_all_lines(race_page, 1'b0, "entry moved, after a drain", slverr);

  // Entry unchanged: the page must end poisoned, with the faults cleared
  // before it is read again
  poisoned_before = poisoned_after;
  if (entry_of(stay_page).mode inside {MODE_ZERO, MODE_RAW}) begin
    fail($sformatf(
         "page %0d stored as %s, expected a compressed mode",
         stay_page,
         mode_name(
             entry_of(stay_page).mode
         )
         ));
  end
  model.poison_allowed[stay_page] = 1'b1;
  model.touched[stay_page] = 1'b1;
  failing_read(stay_page, 40, failing);
  u_axi.wait_read(failing);
  if (failing.resp != RESP_SLVERR) fail("read of the faulted slab not answered with SLVERR");
  clear_faults();
  wait_idle();
  read_all_lines(stay_page, 1'b1, "entry unchanged, idle", slverr);
  reg_read(REG_ERR_POISONED, poisoned_after);
  $display("poison race: ERR_POISONED %0d after the unchanged entry",
           poisoned_after - poisoned_before);
  if (poisoned_after == poisoned_before) fail("no poison request changed the page");
  drain();
  if (!entry_of(stay_page).poison) fail("the failing page's entry reached DRAM without poison");
  read_all_lines(stay_page, 1'b1, "entry unchanged, after a drain", slverr);
endtask

// One read of a page with its own ID, timed from the cycle it is presented
// to R, because a read held back at the host port waits for its AR
task automatic other_page_read(longint unsigned page, int unsigned line, axi_id_t id,
                               output longint cycles, output longint ar_wait);
  rga_read_txn txn;
  longint presented;
  presented = longint'(u_axi.cycle);
  txn = u_axi.read(line_addr(page, line), id);
  u_axi.wait_read(txn);
  cycles  = txn.r_cycle - presented;
  ar_wait = txn.ar_cycle - presented;
endtask

// Reads of pages other than the held one, each alone, against the idle
// bound of its mode plus HELD_MARGIN. The held reads must still be open
// when each one finishes.
task automatic other_page_round(longint unsigned pages[$], int unsigned round, string what,
                                rga_read_txn held[$], output int unsigned missed);
  longint cycles;
  longint ar_wait;
  longint bound;
  longint worst;
  rga_mode_e mode;
  int unsigned held_open;
  missed = 0;
  worst  = 0;
  foreach (pages[i]) begin
    mode  = entry_of(pages[i]).mode;
    bound = idle_bound(mode, LATENCY) + HELD_MARGIN;
    other_page_read(pages[i], (7 * i + round) % LINES_PER_PAGE, axi_id_t'(200 + i), cycles,
                    ar_wait);
    held_open = 0;
    foreach (held[h]) if (!held[h].done) held_open++;
    if (cycles > worst) worst = cycles;
    $display(
        "held: %s: page %0d (%s) read in %0d cycles (AR after %0d), bound %0d, %0d of %0d held reads open",
        what, pages[i], mode_name(mode), cycles, ar_wait, bound, held_open, held.size());
    if (cycles > bound) missed++;
    if (!held_released && held.size() != 0 && held_open != held.size()) begin
      fail($sformatf("%s: a held read finished before the read of page %0d", what, pages[i]));
    end
  end
  $display("figure: held %s: worst %0d over %0d reads, %0d over their bound", what, worst,
           pages.size(), missed);
endtask

// Reads of one page held behind its zero-range step, which waits for the
// page's eviction, whose fill waits on a stalled subchannel. A command steps
// one page at a time, so the host can hold only one page this way, and the
// test holds two reads of it and then eight (past the four park entries).
// Reads of other pages, stored on other subchannels with their map lines
// cached, must keep their idle bounds meanwhile.
task automatic top_held_read_other_pages();
  longint unsigned held_page;
  longint unsigned scratch_page;
  longint unsigned pages[$];
  map_entry_t held_entry;
  map_entry_t entry;
  rga_read_txn held[$];
  logic [31:0] low;
  logic refused;
  int unsigned missed;
  int unsigned missed_total;
  longint unsigned start;
  held_page = 40;
  scratch_page = 41;
  held_released = 1'b0;
  for (longint unsigned page = 0; page < 16; page++) begin
    write_page(page, content_e'(1 + page % (CONTENT_KINDS - 1)), 900 + page);
  end
  write_page(held_page, KIND_RANDOM, 940);
  drain();
  held_entry = entry_of(held_page);
  if (held_entry.mode != MODE_RAW) begin
    fail($sformatf("held page stored as %s, expected raw", mode_name(held_entry.mode)));
  end
  for (longint unsigned page = 0; page < 16; page++) begin
    entry = entry_of(page);
    if (entry.mode != MODE_ZERO && entry.sub != held_entry.sub) pages.push_back(page);
  end
  if (pages.size() == 0) fail("no stored page outside the held page's subchannel");

  // Map lines in the cache, and a reference round with nothing held
  read_page(held_page);
  foreach (pages[i]) void'(u_axi.read(line_addr(pages[i], 0), random_id()));
  u_axi.wait_all();
  other_page_round(pages, 0, "idle", held, missed);
  missed_total = missed;

  // Eviction of the held page with its fill stalled. With the low-water
  // mark one below the frame count, a second dirty frame starts it.
  reg_read(REG_FREE_FRAME_LOW, low);
  reg_write(REG_FREE_FRAME_LOW, 32'(CFG.frames - 1));
  ddr_post(held_entry.sub, DDR_READY, 0);
  void'(u_axi.write(
      line_addr(
          held_page, 3
      ),
      random_id(),
      content_line(
          KIND_RANDOM, 41, 3
      ),
      64'h0000_00ff_0000_0000
  ));
  void'(u_axi.write(line_addr(scratch_page, 0), random_id(), content_line(KIND_WORDS, 42, 0), '1));
  u_axi.wait_all();
  repeat (500) @(posedge clk);

  // The zero-range step waits for the eviction, and the partial write
  // placed before it goes with the frame
  reg_write(REG_ZERO_START, 32'(held_page));
  reg_write(REG_ZERO_COUNT, 32'd1);
  start_command(CMD_ZERO_RANGE, refused);
  if (refused) fail("zero-range refused");
  repeat (1000) @(posedge clk);
  for (int line = 0; line < LINES_PER_PAGE; line++)
    model.base.delete(held_page * LINES_PER_PAGE + line);

  // Two held reads fit the park, eight do not
  for (int line = 0; line < 2; line++) begin
    held.push_back(u_axi.read(line_addr(held_page, line), axi_id_t'(100 + line)));
  end
  repeat (100) @(posedge clk);
  other_page_round(pages, 1, "two reads held", held, missed);
  missed_total += missed;
  for (int line = 2; line < 8; line++) begin
    held.push_back(u_axi.read(line_addr(held_page, line), axi_id_t'(100 + line)));
  end
  repeat (100) @(posedge clk);
  held_round_done = 1'b0;
  fork
    begin
      other_page_round(pages, 2, "eight reads held", held, held_round_missed);
      held_round_done = 1'b1;
    end
  join_none
  start = cycle;
  while (!held_round_done && cycle - start < HELD_WINDOW) @(posedge clk);
  if (!held_round_done) begin
    $display("held: reads of other pages still open %0d cycles after the eighth held read",
             HELD_WINDOW);
  end
  held_released = 1'b1;
  ddr_post(held_entry.sub, DDR_READY, 100);
  while (!held_round_done) @(posedge clk);
  missed = held_round_missed;
  missed_total += missed;
  u_axi.wait_all();
  finish_command(CMD_ZERO_RANGE, COMMAND_CYCLES, "zero-range of the held page");
  reg_write(REG_FREE_FRAME_LOW, low);
  if (missed_total != 0) begin
    fail($sformatf(
         "%0d reads of other pages missed their idle bound plus %0d while reads of page %0d were held",
         missed_total,
         HELD_MARGIN,
         held_page
         ));
  end
  read_pages(held_page, 1);
endtask
