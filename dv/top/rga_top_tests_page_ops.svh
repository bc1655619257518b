// Page operations against evictions, raw-page poison and slab-area accounting

// Zero-range against a pending eviction. FREE_FRAME_LOW one below the frame
// count leaves room for one frame, so page P's dirty frame is the first in
// eviction order, and a write to another page makes P's victim offer
// pending. We cannot see the cycle of the zero-range step from outside, so
// the write to the other page is swept over a window of offsets from the
// CMD write, one cycle apart.
localparam int ZERO_EVICT_FIRST_OFFSET = -24;
localparam int ZERO_EVICT_LAST_OFFSET = 40;
localparam longint unsigned ZERO_EVICT_FIRST_PAGE = 256;
localparam int unsigned ZERO_EVICT_LINES[6] = '{0, 1, 2, 9, 40, 63};

// Set inside a join_none process, so a module variable
rga_write_txn zero_evict_trigger;

task automatic zero_evict_reads(longint unsigned page);
  foreach (ZERO_EVICT_LINES[i])
    void'(u_axi.read(line_addr(page, ZERO_EVICT_LINES[i]), random_id()));
  u_axi.wait_all();
endtask

// One trial. A stored page gets partial writes, so its eviction needs a
// fill, and a read of a line outside the frame that the step must wait for.
// A page never stored gets four whole lines.
task automatic zero_evict_trial(longint unsigned page, longint unsigned other, int offset,
                                bit stored);
  rga_read_txn held;
  logic [31:0] free;
  logic refused;
  longint command_cycle;
  string what;
  what = $sformatf("zero-range of page %0d at offset %0d (%s)", page, offset,
                   stored ? "stored" : "never stored");

  // P's frame, dirty and alone
  for (int line = 0; line < 4; line++) begin
    void'(u_axi.write(
        line_addr(
            page, line
        ),
        random_id(),
        content_line(
            KIND_RANDOM, page, line
        ),
        stored ? {$urandom(), $urandom()} : '1
    ));
  end
  wait_idle();
  reg_read(REG_FREE_FRAMES, free);
  if (free != CFG.frames - 1) fail($sformatf("%s: %0d frames free before the trial", what, free));
  reg_write(REG_ZERO_START, 32'(page));
  reg_write(REG_ZERO_COUNT, 32'd1);
  reg_write(REG_INT_STATUS, 32'd1 << INT_CMD_DONE);
  if (stored) begin
    held = u_axi.read(line_addr(page, 40), random_id());
    while (held.ar_cycle < 0) @(posedge clk);
  end

  // CMD write and the write that takes the last free frame, offset apart
  fork
    begin
      repeat ((offset > 0) ? offset : 0) @(posedge clk);
      zero_evict_trigger =
          u_axi.write(line_addr(other, 0), random_id(), content_line(KIND_WORDS, other, 0), '1);
    end
  join_none
  repeat ((offset < 0) ? -offset : 0) @(posedge clk);
  u_apb.write(REG_CMD, 32'd1 << CMD_ZERO_RANGE, refused);
  command_cycle = longint'(u_axi.cycle);
  wait fork;
  if (refused) fail($sformatf("%s: CMD write refused", what));
  if (stored) u_axi.wait_read(held);
  u_axi.wait_write(zero_evict_trigger);
  $display("zero-evict: %s: AW of page %0d at %0d cycles from the CMD write", what, other,
           zero_evict_trigger.aw_cycle - command_cycle);
  if (!refused) finish_command(CMD_ZERO_RANGE, COMMAND_CYCLES, what);
  model.zero_pages(page, 1);

  // A later write, then reads through the frame and, after a flush and an
  // invalidate, from DRAM
  void'(u_axi.write(line_addr(page, 9), random_id(), content_line(KIND_WORDS, page, 9), '1));
  u_axi.wait_all();
  zero_evict_reads(page);
  flush_and_invalidate();
  zero_evict_reads(page);
endtask

task automatic top_zero_range_evict_race();
  int first_offset;
  int last_offset;
  longint unsigned trials;
  longint unsigned page;
  logic [31:0] low;
  if (!$value$plusargs("ZERO_EVICT_FIRST=%d", first_offset)) first_offset = ZERO_EVICT_FIRST_OFFSET;
  if (!$value$plusargs("ZERO_EVICT_LAST=%d", last_offset)) last_offset = ZERO_EVICT_LAST_OFFSET;
  trials = longint'(last_offset - first_offset + 1);

  // Stored pages of the second half of the trials
  for (longint unsigned i = 0; i < trials; i++) begin
    write_page(ZERO_EVICT_FIRST_PAGE + 4 * i + 2, KIND_WORDS, 3000 + int'(i));
    while (u_axi.requests.writes_pending > 96) @(posedge clk);
  end
  drain();

  reg_read(REG_FREE_FRAME_LOW, low);
  reg_write(REG_FREE_FRAME_LOW, 32'(CFG.frames - 1));
  for (int stored = 0; stored < 2; stored++) begin
    for (int offset = first_offset; offset <= last_offset; offset++) begin
      page = ZERO_EVICT_FIRST_PAGE + 4 * longint'(offset - first_offset) + 2 * stored;
      zero_evict_trial(page, page + 1, offset, stored[0]);
    end
  end
  reg_write(REG_FREE_FRAME_LOW, low);
  $display("zero-evict: %0d trials, offsets %0d to %0d", 2 * trials, first_offset, last_offset);
endtask

// Raw-page poison conversion

// Lines of the CRC segments (low half) and of the chunks (high half) that
// two devices of data stripe `stripe` touch on a raw page with 2^seg_log2
// segments per chunk
function automatic logic [127:0] raw_fault_lines(int unsigned seg_log2, int unsigned stripe,
                                                 int unsigned first_device,
                                                 int unsigned second_device);
  /*verilator no_inline_task*/
  logic [63:0] segment_lines;
  logic [63:0] chunk_lines;
  int unsigned device;
  int unsigned offset;
  int unsigned chunk;
  int unsigned segment;
  int unsigned segment_bytes;
  int unsigned chunk_bytes;
  int unsigned segment_lines_count;
  segment_lines = '0;
  chunk_lines = '0;
  segment_bytes = CHUNK_1K_BYTES >> seg_log2;
  chunk_bytes = CHUNK_1K_BYTES + CRC_BYTES * (1 << seg_log2);
  segment_lines_count = (LINES_PER_PAGE / CHUNKS_PER_PAGE) >> seg_log2;
  for (int d = 0; d < 2; d++) begin
    device = (d == 0) ? first_device : second_device;
    for (int b = 0; b < DEVICE_BYTES; b++) begin
      offset  = STRIPE_BYTES * stripe + DEVICE_BYTES * device + b;
      chunk   = offset / chunk_bytes;
      segment = (offset % chunk_bytes) / (segment_bytes + CRC_BYTES);
      if (chunk >= CHUNKS_PER_PAGE) continue;
      for (int l = 0; l < segment_lines_count; l++) begin
        segment_lines[(LINES_PER_PAGE/CHUNKS_PER_PAGE)*chunk+segment_lines_count*segment+l] = 1'b1;
      end
      chunk_lines[(LINES_PER_PAGE/CHUNKS_PER_PAGE)*chunk+:(LINES_PER_PAGE/CHUNKS_PER_PAGE)] = '1;
    end
  end
  return {chunk_lines, segment_lines};
endfunction

// Every line of a page, returning the lines that answered SLVERR. The page
// model checks the data of the others.
task automatic read_poisoned_lines(longint unsigned page, output logic [63:0] poisoned);
  rga_read_txn reads[$];
  for (int line = 0; line < LINES_PER_PAGE; line++) begin
    reads.push_back(u_axi.read(line_addr(page, line), random_id()));
  end
  u_axi.wait_all();
  poisoned = '0;
  foreach (reads[line]) poisoned[line] = (reads[line].resp == RESP_SLVERR);
endtask

task automatic check_poisoned_lines(longint unsigned page, logic [63:0] expected, string what);
  logic [63:0] poisoned;
  read_poisoned_lines(page, poisoned);
  if (poisoned != expected) begin
    fail($sformatf(
         "page %0d %s: SLVERR on lines %h, the mask holds %h", page, what, poisoned, expected));
  end
endtask

task automatic check_raw_entry(longint unsigned page, bit poison, int unsigned seg_log2,
                               string what);
  map_entry_t entry;
  entry = entry_of(page);
  if (entry.mode != MODE_RAW || entry.poison != poison || entry.seg_log2 != seg_log2) begin
    fail($sformatf(
         "page %0d %s: stored as %s, poison %0b, SEG_LOG2 %0d; expected raw, poison %0b, SEG_LOG2 %0d",
         page,
         what,
         mode_name(
             entry.mode
         ),
         entry.poison,
         entry.seg_log2,
         poison,
         seg_log2
         ));
  end
endtask

// A raw page not held in a frame, two devices failed on every read of data
// stripe 4m, which leaves codeword 5m uncorrectable, and one read of a line
// of a failing segment. The poison request must store the page raw with
// n = 1 and a mask of at least the failing segments' lines and at most
// their chunks' lines.
task automatic poison_convert_trial(longint unsigned page, int unsigned seg_log2);
  map_entry_t entry;
  int unsigned stripe;
  int unsigned first_device;
  int unsigned second_device;
  int unsigned line;
  logic [127:0] fault_lines;
  logic [63:0] segment_lines;
  logic [63:0] chunk_lines;
  logic [63:0] poisoned;
  logic [31:0] poisoned_before;
  logic [31:0] poisoned_after;
  stripe_data_t mask;
  rga_read_txn failing;
  string what;
  what = $sformatf("SEG_LOG2 %0d", seg_log2);

  reg_write(REG_MODE_CTRL, 32'(seg_log2) << 4);
  write_page(page, KIND_RANDOM, 7000 + int'(page));
  drain();
  check_raw_entry(page, 1'b0, seg_log2, {what, ", before the fault"});

  stripe = 4 * $urandom_range(12);
  first_device = $urandom_range(7);
  second_device = (first_device + 1 + $urandom_range(6)) % 8;
  fault_lines = raw_fault_lines(seg_log2, stripe, first_device, second_device);
  segment_lines = fault_lines[63:0];
  chunk_lines = fault_lines[127:64];
  line = 0;
  while (!segment_lines[line]) line++;
  $display("poison convert: page %0d %s, devices %0d and %0d of data stripe %0d, read of line %0d",
           page, what, first_device, second_device, stripe, line);
  $display("poison convert: failing segments' lines %h, their chunks' lines %h", segment_lines,
           chunk_lines);

  // The failing read, then idle with the fault in place
  entry = entry_of(page);
  faults_injected = 1'b1;
  model.poison_allowed[page] = 1'b1;
  reg_read(REG_ERR_POISONED, poisoned_before);
  mask = device_pattern(first_device) | device_pattern(second_device);
  ddr_post(entry.sub, DDR_FLIP, entry.start_stripe + stripe, 1, mask);
  failing = u_axi.read(line_addr(page, line), random_id());
  u_axi.wait_read(failing);
  if (failing.resp != RESP_SLVERR) fail($sformatf("page %0d %s: failing read OKAY", page, what));
  wait_idle();
  clear_faults();
  reg_read(REG_ERR_POISONED, poisoned_after);
  if (poisoned_after - poisoned_before != 1) begin
    fail($sformatf(
         "page %0d %s: ERR_POISONED moved by %0d, expected 1",
         page,
         what,
         poisoned_after - poisoned_before
         ));
  end

  // Every line with the fault gone. From here the model expects exactly
  // the lines that answered SLVERR to stay poisoned.
  read_poisoned_lines(page, poisoned);
  $display("poison convert: page %0d %s: SLVERR on lines %h", page, what, poisoned);
  if ((segment_lines & ~poisoned) != 0) begin
    fail(
        $sformatf(
        "page %0d %s: lines %h of failing segments read OKAY", page, what, segment_lines & ~poisoned
        ));
  end
  if ((poisoned & ~chunk_lines) != 0) begin
    fail($sformatf(
         "page %0d %s: lines %h outside the failing chunks read SLVERR",
         page,
         what,
         poisoned & ~chunk_lines
         ));
  end
  model.poison_allowed.delete(page);
  for (int l = 0; l < LINES_PER_PAGE; l++) begin
    if (poisoned[l]) model.line_poisoned[page*LINES_PER_PAGE+l] = 1'b1;
  end
  check_poisoned_lines(page, poisoned, "read again");

  // The stored entry and mask, from DRAM
  drain();
  check_raw_entry(page, 1'b1, 0, {what, ", after the conversion"});
  check_poisoned_lines(page, poisoned, "from DRAM");

  // A whole-line write clears the poison of its line only
  if (poisoned != 0) begin
    line = 0;
    while (!poisoned[line]) line++;
    void'(u_axi.write(
        line_addr(page, line), random_id(), content_line(KIND_WORDS, page, line), '1
    ));
    u_axi.wait_all();
    poisoned[line] = 1'b0;
    check_poisoned_lines(page, poisoned, "after a whole-line write");
    drain();
    check_poisoned_lines(page, poisoned, "after a whole-line write, from DRAM");
  end
endtask

task automatic top_poison_raw_convert();
  for (int unsigned seg_log2 = 0; seg_log2 < 3; seg_log2++) begin
    poison_convert_trial(700 + 8 * seg_log2, seg_log2);
  end
  reg_write(REG_MODE_CTRL, 32'h20);
endtask

// Free stripes against the slab area

// Every FREE_STRIPES[s] against the stripes from SLAB_BASE up to the limit
// not in a slab, or 0 before the first init
task automatic check_free_stripes(longint unsigned limits[], bit init_done, string what);
  logic [31:0] free;
  longint unsigned expected;
  for (int s = 0; s < N_SUB; s++) begin
    expected = (init_done && limits[s] > slab_base) ? limits[s] - slab_base : 0;
    reg_read(REG_FREE_STRIPES + 12'(4 * s), free);
    if (free != expected) begin
      fail($sformatf(
           "%s: FREE_STRIPES[%0d] reads %0d with SLAB_LIMIT %0d, expected %0d",
           what,
           s,
           free,
           limits[s],
           expected
           ));
    end
  end
endtask

task automatic set_slab_limits(longint unsigned limits[]);
  for (int s = 0; s < N_SUB; s++) reg_write(REG_SLAB_LIMIT + 12'(4 * s), 32'(limits[s]));
endtask

// Reset, READY and the configured capacity, so the block is as before its
// first init
task automatic free_stripes_reset();
  logic [31:0] base;
  @(negedge clk);
  rst_n = 1'b0;
  master_rst_n = 1'b0;
  u_axi.drop_all();
  model.clear_all();
  model.init_done = 1'b0;
  repeat (10) @(negedge clk);
  rst_n = 1'b1;
  master_rst_n = 1'b1;
  wait_status(STATUS_READY, 1'b1, READY_CYCLES, "ready after reset");
  if (host_pages != HOST_PAGES) reg_write(REG_HOST_PAGES, 32'(host_pages));
  reg_read(REG_SLAB_BASE, base);
  if (base != slab_base) fail($sformatf("SLAB_BASE reads %0d, expected %0d", base, slab_base));
endtask

task automatic free_stripes_init(longint unsigned limits[], string what);
  set_slab_limits(limits);
  check_free_stripes(limits, 1'b0, {what, ", before init"});
  command(CMD_INIT);
  wait_status(STATUS_INIT_DONE, 1'b1, 100000, what);
  model.clear_all();
  model.init_done = 1'b1;
  check_free_stripes(limits, 1'b1, {what, ", after init"});
endtask

// Each limit raised in turn to the next value of the list, where that is
// a raise
task automatic free_stripes_raise(ref longint unsigned limits[], input longint unsigned value,
                                  input string what);
  string step;
  for (int s = 0; s < N_SUB; s++) begin
    if (limits[s] >= value) continue;
    limits[s] = value;
    reg_write(REG_SLAB_LIMIT + 12'(4 * s), 32'(value));
    step = $sformatf("%s, SLAB_LIMIT[%0d] raised to %0d", what, s, value);
    check_free_stripes(limits, 1'b1, step);
  end
endtask

// Limits of 0, SLAB_BASE / 2, SLAB_BASE + 30 and SLAB_BASE across the
// subchannels, rotated in the second round, then raised
task automatic top_free_stripes();
  longint unsigned limits  [];
  longint unsigned patterns[4 ];
  limits   = new[N_SUB];
  patterns = '{0, slab_base / 2, slab_base + 30, slab_base};

  // Before any init
  free_stripes_reset();
  check_free_stripes(limits, 1'b0, "after reset");
  for (int s = 0; s < N_SUB; s++) limits[s] = (s % 2 == 0) ? slab_base + 100 : 5;
  set_slab_limits(limits);
  check_free_stripes(limits, 1'b0, "before init, limits above and below SLAB_BASE");
  for (int s = 0; s < N_SUB; s++) limits[s] = (s % 2 == 0) ? slab_base : slab_base + 200;
  set_slab_limits(limits);
  check_free_stripes(limits, 1'b0, "before init, limits at and above SLAB_BASE");

  for (int round = 0; round < 2; round++) begin
    if (round != 0) free_stripes_reset();
    for (int s = 0; s < N_SUB; s++) limits[s] = patterns[(s+2*round)%4];
    free_stripes_init(limits, $sformatf("round %0d", round));
    free_stripes_raise(limits, slab_base / 2, $sformatf("round %0d", round));
    free_stripes_raise(limits, slab_base + 30, $sformatf("round %0d", round));
  end

  // Whole slab areas, and pages stored in them
  free_stripes_raise(limits, slab_base + SLAB_STRIPES, "whole areas");
  for (int page = 0; page < 4; page++) write_page(page, content_e'(1 + page), 9000 + page);
  drain();
  read_pages(0, 4);
endtask
