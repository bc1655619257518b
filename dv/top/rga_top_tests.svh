// Top-level tests, included in rga_top_tb

// Page contents
typedef enum int {
  KIND_ZERO,
  KIND_RANDOM,
  KIND_WORDS,
  KIND_QUARTER_SELF,
  KIND_REPEATED,
  KIND_SPARSE
} content_e;

localparam int unsigned CONTENT_KINDS = 6;

function automatic logic [31:0] mix(logic [31:0] a, logic [31:0] b);
  /*verilator no_inline_task*/
  logic [31:0] value;
  value = a * 32'h9e37_79b1 ^ b * 32'h85eb_ca6b;
  value = value ^ (value >> 15);
  value = value * 32'hc2b2_ae35;
  return value ^ (value >> 13);
endfunction

function automatic logic [7:0] content_byte(content_e kind, int unsigned seed, int unsigned offset);
  /*verilator no_inline_task*/
  int unsigned quarter;
  int unsigned period;
  case (kind)
    KIND_ZERO: return 8'h00;
    KIND_RANDOM: return mix(seed, offset) >> 8;
    KIND_WORDS: return mix(seed, mix(offset / 8, seed) % 24) >> (8 * (offset % 4));
    KIND_QUARTER_SELF: begin
      quarter = offset / CHUNK_1K_BYTES;
      period  = 40 + 24 * quarter;
      return mix(seed + quarter, (offset % CHUNK_1K_BYTES) % period) >> 8;
    end
    KIND_REPEATED: begin
      if (offset % CHUNK_1K_BYTES >= 700) return 8'h00;
      return mix(seed, offset % CHUNK_1K_BYTES) >> 8;
    end
    KIND_SPARSE: return (mix(seed, offset) % 61 == 0) ? 8'(mix(offset, seed)) : 8'h00;
    default: return 8'h00;
  endcase
endfunction

function automatic line_data_t content_line(content_e kind, int unsigned seed, int unsigned line);
  /*verilator no_inline_task*/
  line_data_t data;
  for (int b = 0; b < LINE_BYTES; b++)
  data[8*b+:8] = content_byte(kind, seed, LINE_BYTES * line + b);
  return data;
endfunction

function automatic longint unsigned line_addr(longint unsigned page, int unsigned line);
  /*verilator no_inline_task*/
  return (page << PAGE_OFFSET_WIDTH) | (longint'(line) << 6);
endfunction

function automatic axi_id_t random_id(int unsigned ids = 16);
  /*verilator no_inline_task*/
  return axi_id_t'($urandom_range(ids - 1));
endfunction

localparam longint unsigned CAPACITY_TEST_STRIPES = 300;
localparam longint unsigned WIDE_SLAB_STRIPES = 65536;
localparam longint unsigned COMMAND_CYCLES = 400000;
localparam longint unsigned MAP_SETS = CFG.map_entries / (MAP_ENTRIES_PER_STRIPE * MAP_WAYS);
localparam longint unsigned DRAIN_LINES_PER_SET = 40;
localparam longint unsigned DRAIN_PAGES = DRAIN_LINES_PER_SET * MAP_SETS * MAP_ENTRIES_PER_STRIPE;

rga_page_model model;
longint unsigned host_pages;

// Register helpers
task automatic reg_write(logic [11:0] addr, logic [31:0] data);
  u_apb.write_ok(addr, data);
endtask

task automatic reg_read(logic [11:0] addr, output logic [31:0] data);
  u_apb.read_ok(addr, data);
endtask

// Block-level steps. Drains, commands and status polls run one at a time
// in the step process below, and a test posts one and waits for it. Each
// step body is then compiled once, because Verilator inlines a timed task
// at every call site and the test sequence grew too large to compile.
typedef enum int {
  STEP_WAIT_STATUS,
  STEP_COMMAND,
  STEP_WAIT_IDLE,
  STEP_FLUSH_AND_INVALIDATE,
  STEP_DRAIN,
  STEP_STARTUP,
  STEP_RUN_COMMAND,
  STEP_FINISH_COMMAND
} step_e;

typedef struct {
  step_e kind;
  longint unsigned value;
  longint unsigned extra;
  longint unsigned limit;
  string what;
} step_t;

step_t steps[$];
longint unsigned steps_posted = 0;
longint unsigned steps_done = 0;

task automatic run_step(step_e kind, longint unsigned value = 0, longint unsigned extra = 0,
                        longint unsigned limit = 0, string what = "");
  step_t step;
  longint unsigned ticket;
  step.kind  = kind;
  step.value = value;
  step.extra = extra;
  step.limit = limit;
  step.what  = what;
  steps.push_back(step);
  steps_posted++;
  ticket = steps_posted;
  while (steps_done < ticket) @(posedge clk);
endtask

task automatic wait_status(int unsigned field, logic value, longint unsigned limit, string what);
  run_step(STEP_WAIT_STATUS, field, longint'(value), limit, what);
endtask

task automatic command(int unsigned bit_index);
  run_step(STEP_COMMAND, bit_index);
endtask

task automatic wait_idle();
  run_step(STEP_WAIT_IDLE);
endtask

task automatic flush_and_invalidate();
  run_step(STEP_FLUSH_AND_INVALIDATE);
endtask

task automatic drain();
  run_step(STEP_DRAIN);
endtask

// Start-up: READY, capacity and slab areas, init. Subchannels from
// startup_slab_areas on keep their reset limit of 0, so no slab area.
int unsigned startup_slab_areas = N_SUB;

task automatic startup(longint unsigned pages = HOST_PAGES,
                       longint unsigned slab_stripes = SLAB_STRIPES);
  run_step(STEP_STARTUP, pages, slab_stripes);
endtask

task automatic run_command(int unsigned bit_index, string what);
  run_step(STEP_RUN_COMMAND, bit_index, 0, COMMAND_CYCLES, what);
endtask

task automatic finish_command(int unsigned bit_index, longint unsigned limit, string what);
  run_step(STEP_FINISH_COMMAND, bit_index, 0, limit, what);
endtask

// Step bodies, called only from the step process
task automatic step_wait_status(int unsigned field, logic value, longint unsigned limit,
                                string what);
  logic [31:0] status;
  longint unsigned start;
  start = cycle;
  forever begin
    reg_read(REG_STATUS, status);
    if (status[field] == value) break;
    if (cycle - start > limit) begin
      fail($sformatf("%s: STATUS bit %0d not %0b after %0d cycles", what, field, value, limit));
      break;
    end
    repeat (8) @(posedge clk);
  end
endtask

task automatic step_command(int unsigned bit_index);
  logic [31:0] status;
  longint unsigned start;
  start = cycle;
  do begin
    reg_read(REG_CMD_STATUS, status);
    if (status[0]) repeat (16) @(posedge clk);
  end while (status[0] && cycle - start < COMMAND_CYCLES);
  reg_write(REG_CMD, 32'd1 << bit_index);
  do begin
    repeat (16) @(posedge clk);
    reg_read(REG_CMD_STATUS, status);
  end while (status[0] && cycle - start < COMMAND_CYCLES);
  if (status[0]) begin
    fail($sformatf("command %0d still busy after %0d cycles", bit_index, COMMAND_CYCLES));
    errors += u_axi.errors + u_apb.errors;
    $display("FAIL: stopped");
    $fatal(1);
  end
endtask

task automatic step_wait_idle();
  u_axi.wait_all();
  step_wait_status(STATUS_IDLE, 1'b1, 200000, "idle");
endtask

// A flush only promises the map lines that were dirty when it started, and
// its own commits dirty more, so a second flush writes those back
task automatic step_flush_and_invalidate();
  for (int pass = 0; pass < 2; pass++) begin
    step_wait_idle();
    step_command(CMD_FLUSH);
  end
  step_wait_idle();
  step_command(CMD_INVALIDATE);
  step_wait_idle();
endtask

// Drains flush twice and invalidate. With +DRAIN=pressure they use pressure
// instead: zero pages at the top of the capacity push every other page out
// of the page buffer, then reads of map lines the tests do not use push
// every dirty map line out to its stripe. The scratch pages stay dirty, but
// their stored entries are zero, so the DRAM image is complete. Tests keep
// their pages below DRAIN_PAGES from the top so that both drains work.
bit drain_by_flush = 1'b1;

task automatic step_drain();
  longint unsigned groups;
  longint unsigned first_group;
  u_axi.wait_all();
  if (drain_by_flush) begin
    step_flush_and_invalidate();
    return;
  end
  for (int i = 0; i < CFG.frames + 2; i++) begin
    for (int line = 0; line < LINES_PER_PAGE; line++) begin
      void'(u_axi.write(line_addr(host_pages - 1 - i, line), random_id(), '0, '1));
    end
  end
  step_wait_idle();
  groups = host_pages / MAP_ENTRIES_PER_STRIPE;
  if (groups > DRAIN_LINES_PER_SET * MAP_SETS) groups = DRAIN_LINES_PER_SET * MAP_SETS;
  first_group = host_pages / MAP_ENTRIES_PER_STRIPE - groups;
  for (longint unsigned group = first_group; group < first_group + groups; group++) begin
    void'(u_axi.read(line_addr(group * MAP_ENTRIES_PER_STRIPE, 0), random_id()));
  end
  step_wait_idle();
endtask

task automatic step_startup(longint unsigned pages, longint unsigned slab_stripes);
  step_wait_status(STATUS_READY, 1'b1, READY_CYCLES, "start-up");
  if (pages != HOST_PAGES) reg_write(REG_HOST_PAGES, 32'(pages));
  slab_base = (pages + 4 * N_SUB - 1) / (4 * N_SUB);
  for (int s = 0; s < startup_slab_areas; s++)
    reg_write(REG_SLAB_LIMIT + 12'(4 * s), 32'(slab_base + slab_stripes));
  step_command(CMD_INIT);
  step_wait_status(STATUS_INIT_DONE, 1'b1, 100000, "init");
  host_pages = pages;
  model.host_pages = pages;
  model.clear_all();
  model.init_done = 1'b1;
endtask

task automatic step_finish_command(int unsigned bit_index, longint unsigned limit, string what);
  logic [31:0] status;
  logic [31:0] raw_events;
  longint unsigned start;
  start = cycle;
  do begin
    repeat (16) @(posedge clk);
    reg_read(REG_CMD_STATUS, status);
  end while (status[0] && cycle - start < limit);
  if (status[0]) begin
    fail($sformatf("%s: still busy after %0d cycles", what, limit));
    return;
  end
  if (status[7:4] != 4'(1 << bit_index)) begin
    fail($sformatf("%s: CMD_STATUS.LAST reads %h", what, status[7:4]));
  end
  reg_read(REG_INT_RAW, raw_events);
  if (!raw_events[INT_CMD_DONE]) fail($sformatf("%s: no CMD_DONE event", what));
  reg_write(REG_INT_STATUS, 32'd1 << INT_CMD_DONE);
endtask

task automatic step_run_command(int unsigned bit_index, string what);
  logic refused;
  start_command(bit_index, refused);
  if (refused) fail($sformatf("%s: CMD write refused", what));
  else step_finish_command(bit_index, COMMAND_CYCLES, what);
endtask

// The step running, for the watchdog's report
step_t step_now;
bit step_busy = 1'b0;
longint unsigned step_start_cycle = 0;

initial begin
  forever begin
    while (steps.size() == 0) @(posedge clk);
    step_now = steps.pop_front();
    step_busy = 1'b1;
    step_start_cycle = cycle;
    case (step_now.kind)
      STEP_WAIT_STATUS:
      step_wait_status(int'(step_now.value), step_now.extra[0], step_now.limit, step_now.what);
      STEP_COMMAND: step_command(int'(step_now.value));
      STEP_WAIT_IDLE: step_wait_idle();
      STEP_FLUSH_AND_INVALIDATE: step_flush_and_invalidate();
      STEP_DRAIN: step_drain();
      STEP_STARTUP: step_startup(step_now.value, step_now.extra);
      STEP_RUN_COMMAND: step_run_command(int'(step_now.value), step_now.what);
      STEP_FINISH_COMMAND: step_finish_command(int'(step_now.value), step_now.limit, step_now.what);
      default: fail($sformatf("unknown step %0d", step_now.kind));
    endcase
    step_busy = 1'b0;
    steps_done++;
  end
end

// Host traffic
task automatic write_page(longint unsigned page, content_e kind, int unsigned seed);
  for (int line = 0; line < LINES_PER_PAGE; line++) begin
    void'(u_axi.write(line_addr(page, line), random_id(), content_line(kind, seed, line), '1));
  end
endtask

task automatic read_page(longint unsigned page);
  for (int line = 0; line < LINES_PER_PAGE; line++) begin
    void'(u_axi.read(line_addr(page, line), random_id()));
  end
endtask

task automatic read_pages(longint unsigned first, longint unsigned count);
  for (longint unsigned page = first; page < first + count; page++) read_page(page);
  u_axi.wait_all();
endtask

// Lines 0, 21, 42 and 63 of each page, the rest is left to the dump check
task automatic sample_pages(longint unsigned first, longint unsigned count);
  for (longint unsigned page = first; page < first + count; page++) begin
    for (int line = 0; line < LINES_PER_PAGE; line += 21) begin
      void'(u_axi.read(line_addr(page, line), random_id()));
    end
  end
  u_axi.wait_all();
endtask

// CXL link side: a stream of 64-byte MemRd and MemWr with a credit limit
task automatic link_traffic(int unsigned count, int unsigned read_percent,
                            longint unsigned first_page, longint unsigned pages,
                            int unsigned full_percent, int unsigned credits,
                            int unsigned gap_percent);
  longint unsigned addr;
  line_mask_t strobe;
  for (int i = 0; i < count; i++) begin
    while (u_axi.requests.reads_pending + u_axi.requests.writes_pending >= credits) @(posedge clk);
    addr = line_addr(first_page + $urandom_range(pages - 1), $urandom_range(LINES_PER_PAGE - 1));
    if ($urandom_range(99) < read_percent) begin
      void'(u_axi.read(addr, random_id()));
    end else begin
      strobe = ($urandom_range(99) < full_percent) ? '1 : {$urandom(), $urandom()};
      void'(u_axi.write(addr, random_id(), content_line(KIND_RANDOM, $urandom(), 0), strobe));
    end
    while ($urandom_range(99) < gap_percent) @(posedge clk);
  end
endtask

// One idle read, measured from the AR handshake to the R handshake
task automatic timed_read(longint unsigned page, int unsigned line, output longint cycles);
  rga_read_txn txn;
  repeat (4) @(posedge clk);
  txn = u_axi.read(line_addr(page, line), random_id());
  u_axi.wait_read(txn);
  cycles = txn.r_cycle - txn.ar_cycle;
endtask

function automatic longint idle_bound(rga_mode_e mode, int unsigned latency);
  /*verilator no_inline_task*/
  case (mode)
    MODE_LZ4_4K: return latency + 168;
    MODE_DEFL_1K: return latency + 720;
    default: return latency + 72;
  endcase
endfunction

function automatic string mode_name(rga_mode_e mode);
  /*verilator no_inline_task*/
  case (mode)
    MODE_ZERO: return "zero";
    MODE_RAW: return "raw";
    MODE_LZ4_4K: return "LZ4-4K";
    MODE_LZ4_1K: return "LZ4-1K";
    MODE_DEFL_4K: return "Deflate-4K";
    MODE_DEFL_1K: return "Deflate-1K";
    default: return "?";
  endcase
endfunction

task automatic top_write_read();
  for (int page = 0; page < CFG.frames + 8; page++) begin
    write_page(page, content_e'(page % CONTENT_KINDS), page);
    if (page % 4 == 3) sample_pages(page - 3, 4);
  end
  drain();
  read_pages(0, CFG.frames + 8);
endtask

task automatic top_partial_write();
  line_mask_t strobe;
  for (int page = 0; page < CFG.frames + 8; page++) write_page(page, KIND_WORDS, page);
  drain();
  for (int i = 0; i < 120; i++) begin
    case ($urandom_range(
        3
    ))
      0: strobe = '0;
      1: strobe = '1;
      default: strobe = {$urandom(), $urandom()};
    endcase
    void'(u_axi.write(
        line_addr(
            $urandom_range(CFG.frames + 15), $urandom_range(63)
        ),
        random_id(),
        content_line(
            KIND_RANDOM, i, 0
        ),
        strobe
    ));
    if (i % 60 == 59) drain();
  end
  sample_pages(0, CFG.frames + 16);
  drain();
  sample_pages(0, CFG.frames + 16);
endtask

task automatic top_read_after_partial_write();
  rga_mode_e mode;
  longint cycles;
  write_page(5, KIND_QUARTER_SELF, 5);
  drain();
  mode = entry_of(5).mode;
  void'(u_axi.read(line_addr(5, 1), random_id()));
  u_axi.wait_all();
  void'(u_axi.write(
      line_addr(5, 0), random_id(), content_line(KIND_RANDOM, 9, 0), 64'h0000_0000_ffff_0000
  ));
  u_axi.wait_all();
  timed_read(5, 63, cycles);
  $display("latency: %s page, line 63 after a partial write of line 0: %0d cycles (target %0d)",
           mode_name(mode), cycles, idle_bound(mode, LATENCY));
  if (mode != MODE_LZ4_1K) fail($sformatf("page 5 stored as %s, expected LZ4-1K", mode_name(mode)));
  if (cycles > idle_bound(mode, LATENCY)) fail("read after partial write misses its idle bound");
  read_page(5);
  u_axi.wait_all();
endtask

// Every frame dirty while the stripe ports accept nothing, then a write to
// a new page that must wait for a frame, and a read of that page
task automatic top_write_waits_frame();
  rga_read_txn waiting_read;
  ddr_post_all(DDR_READY, 0);
  for (int page = 0; page < CFG.frames + 2; page++) write_page(page, KIND_WORDS, 11 * page);
  repeat (5000) @(posedge clk);
  waiting_read = u_axi.read(line_addr(CFG.frames + 1, 5), random_id());
  repeat (2000) @(posedge clk);
  ddr_post_all(DDR_READY, 100);
  u_axi.wait_read(waiting_read);
  u_axi.wait_all();
  for (int page = CFG.frames + 2; page < 4 * CFG.frames; page++) begin
    write_page(page, content_e'(1 + page % (CONTENT_KINDS - 1)), 7 * page);
    void'(u_axi.read(line_addr(page, 0), random_id()));
  end
  sample_pages(0, 4 * CFG.frames);
  drain();
  sample_pages(0, 4 * CFG.frames);
endtask

// The write to page P lands at a swept delay after the write that starts
// P's eviction, so it meets every phase from fill to commit
task automatic top_evict_write_race();
  int delays[] = '{0, 2, 8, 32, 64, 100, 200, 400, 600, 800, 1100, 1400, 1700, 2000, 3000};
  longint unsigned first;
  logic [31:0] low;
  reg_read(REG_FREE_FRAME_LOW, low);
  foreach (delays[i]) begin
    first = 64 * i;
    for (int page = 0; page < CFG.frames - low; page++) begin
      write_page(first + page, KIND_WORDS, page + i);
      u_axi.wait_all();
    end
    void'(u_axi.write(line_addr(first, 0), random_id(), content_line(KIND_RANDOM, i, 1), '1));
    write_page(first + CFG.frames, KIND_QUARTER_SELF, i);
    repeat (delays[i]) @(posedge clk);
    void'(u_axi.write(
        line_addr(first, 7), random_id(), content_line(KIND_RANDOM, i, 2), {$urandom(), $urandom()}
    ));
    void'(u_axi.read(line_addr(first, 7), random_id()));
    u_axi.wait_all();
    read_page(first);
    drain();
    read_page(first);
    u_axi.wait_all();
  end
endtask

// Pages one map set apart, more of them than the set has ways, with slow
// stripe ports so write-backs queue behind lookups
task automatic top_map_thrash();
  longint unsigned stride;
  longint unsigned pages;
  stride = MAP_SETS * MAP_ENTRIES_PER_STRIPE;
  pages  = MAP_WAYS + 4;
  ddr_post_all(DDR_LATENCY, 150);
  ddr_post_all(DDR_READY, 50);
  for (int round = 0; round < 2; round++) begin
    for (int i = 0; i < pages; i++) begin
      write_page(i * stride + round, content_e'(1 + (i + round) % (CONTENT_KINDS - 1)), i + round);
    end
    u_axi.wait_all();

    // Frames out, so every read below needs its map entry
    for (int i = 0; i < CFG.frames + 2; i++) write_page(i * stride + 2, KIND_ZERO, 0);
    wait_idle();
    for (int i = 0; i < pages; i++) begin
      for (int line = 0; line < LINES_PER_PAGE; line += 9) begin
        void'(u_axi.read(line_addr(i * stride + round, line), random_id()));
      end
    end
    u_axi.wait_all();
    for (int i = pages - 1; i >= 0; i--) sample_pages(i * stride + round, 1);
  end
  ddr_post_all(DDR_LATENCY, LATENCY);
  ddr_post_all(DDR_READY, 100);
endtask

task automatic top_capacity_exhausted();
  logic [31:0] raw_events;
  reg_write(REG_INT_STATUS, 32'h1f);
  reg_write(REG_INT_ENABLE, 32'd1 << INT_CAPACITY_LOW);
  for (int page = 0; page < 2 * CFG.frames; page++) write_page(page, KIND_RANDOM, page);
  repeat (20000) @(posedge clk);
  reg_read(REG_INT_RAW, raw_events);
  if (!raw_events[INT_CAPACITY_LOW]) fail("no capacity event with the slab areas full");
  if (!irq) fail("irq low with an enabled capacity event");
  for (int s = 0; s < N_SUB; s++) begin
    reg_write(REG_SLAB_LIMIT + 12'(4 * s), 32'(slab_base + SLAB_STRIPES));
  end
  reg_write(REG_INT_STATUS, 32'h1f);
  u_axi.wait_all();
  read_pages(0, 2 * CFG.frames);
  drain();
  read_pages(0, 2 * CFG.frames);
endtask

task automatic top_backpressure();
  u_axi.set_backpressure(40, 40);
  u_axi.requests.w_first_percent = 50;
  ddr_post_all(DDR_READY, 40);
  ddr_post_all(DDR_JITTER, 16);
  link_traffic(500, 50, 0, 2 * CFG.frames, 60, 64, 10);
  u_axi.wait_all();
  drain();
  sample_pages(0, 2 * CFG.frames);
  u_axi.set_backpressure(100, 100);
  u_axi.requests.w_first_percent = 0;
  ddr_post_all(DDR_READY, 100);
  ddr_post_all(DDR_JITTER, 0);
endtask

// Writes to more than twice as many pages as there are frames, so evictions run
// all along, with reads of pages written earlier and mostly evicted
task automatic top_evict_pressure();
  longint unsigned pages;
  pages = 2 * CFG.frames + 8;
  for (longint unsigned page = 0; page < pages; page++) begin
    write_page(page, content_e'(1 + page % (CONTENT_KINDS - 1)), 40 + page);
    if (page >= 4) begin
      for (int i = 0; i < 8; i++) begin
        void'(u_axi.read(line_addr($urandom_range(page - 1), $urandom_range(63)), random_id()));
      end
    end
    while (u_axi.requests.writes_pending > 96) @(posedge clk);
  end
  u_axi.wait_all();
  for (longint unsigned page = 0; page < pages; page++) begin
    void'(u_axi.write(
        line_addr(
            page, $urandom_range(63)
        ),
        random_id(),
        content_line(
            KIND_RANDOM, page, 3
        ),
        {
          $urandom(), $urandom()
        }
    ));
  end
  sample_pages(0, pages);
  drain();
  sample_pages(0, pages);
endtask

task automatic top_axi_errors();
  u_axi.requests.w_first_percent = 100;
  void'(u_axi.read(line_addr(1, 0), random_id(), 8'd1));
  void'(u_axi.read(line_addr(1, 0), random_id(), 8'd0, 3'd5));
  void'(u_axi.read(line_addr(1, 0) + 32, random_id()));
  void'(u_axi.read(line_addr(1, 0), random_id(), 8'd0, 3'(AXI_SIZE_LINE), 2'b11));
  void'(u_axi.write(line_addr(1, 0), random_id(), '1, '1, 8'd3));
  void'(u_axi.write(line_addr(1, 1) + 8, random_id(), '1, '1));
  void'(u_axi.read(line_addr(host_pages, 0), random_id()));
  void'(u_axi.write(line_addr(host_pages + 3, 5), random_id(), '1, '1));
  void'(u_axi.write(
      line_addr(
          2, 0
      ),
      random_id(),
      content_line(
          KIND_RANDOM, 1, 0
      ),
      '1,
      8'd0,
      3'(AXI_SIZE_LINE),
      AXI_BURST_INCR,
      1'b1
  ));
  void'(u_axi.read(line_addr(2, 0), random_id(), 8'd0, 3'(AXI_SIZE_LINE), AXI_BURST_INCR, 1'b1));
  u_axi.wait_all();
  link_traffic(1000, 50, 0, 8, 100, 512, 0);
  u_axi.wait_all();
  $display("axi: %0d writes had W before AW, peak %0d reads and %0d writes outstanding",
           u_axi.w_before_aw, u_axi.peak_reads_outstanding, u_axi.peak_writes_outstanding);
  u_axi.requests.w_first_percent = 0;
endtask

// Quotable figures, one line each
function automatic void report_figure(string what, longint worst, real mean, longint count,
                                      longint target);
  if (target < 0) begin
    $display("figure: %s: worst %0d, mean %0.1f over %0d reads, no stated target", what, worst,
             mean, count);
  end else begin
    $display("figure: %s: worst %0d, mean %0.1f over %0d reads, target %0d, %s", what, worst, mean,
             count, target, (worst <= target) ? "met" : "MISSED");
  end
endfunction

// Every line of a stored page read alone at one value of L. The first read
// brings the map line into the cache, and every timed read must then reach
// DRAM for its data but not for its entry. A negative bound reports only.
task automatic idle_sweep(longint unsigned page, rga_mode_e mode, int unsigned latency,
                          longint bound);
  longint cycles;
  longint worst;
  longint total;
  longint unsigned map_before;
  longint unsigned data_before;
  timed_read(page, 1, cycles);
  worst = 0;
  total = 0;
  for (int line = 0; line < LINES_PER_PAGE; line++) begin
    map_before  = stripe_reads_total(1'b1);
    data_before = stripe_reads_total(1'b0);
    timed_read(page, line, cycles);
    total += cycles;
    if (cycles > worst) worst = cycles;
    $display("latency: L %0d %s line %0d: %0d cycles", latency, mode_name(mode), line, cycles);
    if (bound >= 0 && cycles > bound) begin
      fail($sformatf(
           "idle read of %s line %0d at L %0d takes %0d cycles, bound %0d",
           mode_name(
               mode
           ),
           line,
           latency,
           cycles,
           bound
           ));
    end
    if (stripe_reads_total(1'b0) == data_before) begin
      fail($sformatf(
           "%s line %0d read no data stripe, so the page still had a frame", mode_name(mode), line
           ));
    end
    if (stripe_reads_total(1'b1) != map_before) begin
      fail($sformatf(
           "%s line %0d read a map-table stripe, so its entry was not cached", mode_name(mode), line
           ));
    end
  end
  report_figure($sformatf("idle %s L=%0d page %0d", mode_name(mode), latency, page), worst,
                real'(total) / LINES_PER_PAGE, LINES_PER_PAGE, bound);
endtask

// First page of first..first+count-1 stored in each wanted mode
task automatic pick_pages(longint unsigned first, longint unsigned count, rga_mode_e wanted[],
                          output longint chosen[]);
  rga_mode_e mode;
  chosen = new[wanted.size()];
  foreach (chosen[w]) chosen[w] = -1;
  for (longint unsigned page = first; page < first + count; page++) begin
    mode = entry_of(page).mode;
    $display("latency: page %0d stored as %s", page, mode_name(mode));
    foreach (wanted[w]) if (chosen[w] < 0 && mode == wanted[w]) chosen[w] = page;
  end
  foreach (wanted[w]) begin
    if (chosen[w] < 0) fail($sformatf("no candidate page was stored as %s", mode_name(wanted[w])));
  end
endtask

task automatic set_latency(int unsigned latency);
  ddr_post_all(DDR_LATENCY, latency);
  reg_write(REG_DRAM_LATENCY, 32'(latency));
endtask

// Idle latency of every line position of a stored LZ4-1K and LZ4-4K page,
// at two values of L
task automatic top_idle_latency();
  int latencies[2] = '{40, 120};
  content_e kinds[6] = '{
      KIND_QUARTER_SELF,
      KIND_REPEATED,
      KIND_WORDS,
      KIND_SPARSE,
      KIND_QUARTER_SELF,
      KIND_REPEATED
  };
  rga_mode_e wanted[] = '{MODE_LZ4_1K, MODE_LZ4_4K};
  longint chosen[];
  foreach (kinds[k]) write_page(10 + k, kinds[k], 77 + k);
  drain();
  pick_pages(10, 6, wanted, chosen);
  foreach (latencies[l]) begin
    set_latency(latencies[l]);
    foreach (wanted[w]) begin
      if (chosen[w] >= 0)
        idle_sweep(chosen[w], wanted[w], latencies[l], idle_bound(wanted[w], latencies[l]));
    end
  end
  set_latency(LATENCY);
endtask

// Zero-range while the pages' evictions are in flight, then writes behind it
task automatic top_zero_range_during_evict();
  for (int page = 0; page < 2 * CFG.frames; page++) write_page(page, KIND_WORDS, 500 + page);
  u_axi.wait_all();
  reg_write(REG_ZERO_START, 32'd0);
  reg_write(REG_ZERO_COUNT, 32'(CFG.frames));
  command(CMD_ZERO_RANGE);
  model.zero_pages(0, CFG.frames);
  void'(u_axi.write(line_addr(3, 9), random_id(), content_line(KIND_RANDOM, 3, 9), '1));
  read_pages(0, 2 * CFG.frames);
  drain();
  read_pages(0, 2 * CFG.frames);
endtask

task automatic top_csr();
  logic [31:0] value;
  logic slverr;
  reg_read(REG_ID, value);
  if (value != ID_VALUE) fail($sformatf("ID reads %h", value));
  reg_read(REG_FRAMES, value);
  if (value != CFG.frames) fail($sformatf("FRAMES reads %0d", value));
  reg_read(REG_SLAB_BASE, value);
  if (value != slab_base) fail($sformatf("SLAB_BASE reads %0d, expected %0d", value, slab_base));
  reg_read(REG_STAT_BASE, value);
  if (value != host_pages) fail($sformatf("STAT_PAGES[0] reads %0d after init", value));
  for (int s = 0; s < N_SUB; s++) begin
    reg_read(REG_FREE_STRIPES + 12'(4 * s), value);
    if (value != SLAB_STRIPES) fail($sformatf("FREE_STRIPES[%0d] reads %0d after init", s, value));
  end
  u_apb.write(REG_SLAB_LIMIT, 32'(slab_base + 1), slverr);
  if (!slverr) fail("lowering SLAB_LIMIT after init not refused");
  u_apb.read(12'hFFC, value, slverr);
  if (!slverr || value != 0) fail("unmapped read not refused with zero data");
  u_apb.write(REG_ID, 32'h1234, slverr);
  if (!slverr) fail("write to ID not refused");
  u_apb.read(REG_MU_BLK + 12'd2, value, slverr);
  if (!slverr) fail("unaligned read not refused");
endtask

task automatic top_same_line_order();
  int unsigned line;
  store_pages(40, 1, KIND_WORDS);
  for (int i = 0; i < 400; i++) begin
    line = $urandom_range(3);
    void'(u_axi.read(line_addr(40, line), random_id(4)));
    void'(u_axi.write(
        line_addr(
            40, line
        ),
        random_id(
            4
        ),
        content_line(
            KIND_RANDOM, i, line
        ),
        ($urandom_range(
            1) == 0) ? '1 : {$urandom(), $urandom()}
    ));
    if ($urandom_range(3) == 0) void'(u_axi.read(line_addr(40, line), random_id(4)));
    if (i % 50 == 49) drain();
    while ($urandom_range(1) == 0) @(posedge clk);
  end
  read_pages(40, 1);
endtask

// Chunk sizes over a wide range, so CRC bytes cross codeword boundaries
task automatic top_crc_stripe_boundary();
  map_entry_t entry;
  int unsigned pushed;
  int unsigned empty_segments;
  longint unsigned size;
  longint unsigned segments;
  longint unsigned segment_size;
  line_data_t data;
  int unsigned offset;

  pushed = 0;
  empty_segments = 0;

  // Four copies of a quarter holding a random prefix of 17p + 3 bytes
  for (int page = 0; page < 64; page++) begin
    for (int line = 0; line < LINES_PER_PAGE; line++) begin
      for (int b = 0; b < LINE_BYTES; b++) begin
        offset = (LINE_BYTES * line + b) % CHUNK_1K_BYTES;
        data[8*b+:8] = (offset < 17 * page + 3) ? 8'(mix(page, offset) >> 8) : 8'h00;
      end
      void'(u_axi.write(line_addr(page, line), random_id(), data, '1));
    end
  end
  drain();
  read_pages(0, 64);
  for (int page = 0; page < 64; page++) begin
    entry = entry_of(page);
    segments = longint'(1) << entry.seg_log2;
    for (int c = 0; c < CHUNKS_PER_PAGE; c++) begin
      size = entry.chunk_len[c];
      if (size == 0) continue;
      segment_size = (size + segments - 1) / segments;
      if ((segments - 1) * segment_size >= size) empty_segments++;
    end
    size = entry.chunk_len[0];
    if (entry.mode == MODE_LZ4_4K && (size + 63) / 64 != (size + 16 + 63) / 64) pushed++;
  end
  $display(
      "crc: %0d LZ4-4K pages pushed into one more codeword by their CRCs, %0d chunks with an empty segment",
      pushed, empty_segments);
endtask

// A read held on the old slab while the page's eviction commits a new one
task automatic top_old_slab_read();
  map_entry_t  entry;
  rga_read_txn held;
  store_pages(100, 1, KIND_WORDS);
  void'(u_axi.read(line_addr(100, 0), random_id()));
  u_axi.wait_all();
  entry = entry_of(100);

  // The old slab's subchannel takes no command while page 100 is rewritten,
  // evicted and other pages are stored, so the held read's stripes are read
  // last
  ddr_post(entry.sub, DDR_READY, 0);
  held = u_axi.read(line_addr(100, 40), random_id());
  write_page(100, KIND_RANDOM, 7);
  for (int page = 101; page < 101 + CFG.frames; page++) write_page(page, KIND_WORDS, page);
  repeat (20000) @(posedge clk);
  ddr_post(entry.sub, DDR_READY, 100);
  u_axi.wait_read(held);
  u_axi.wait_all();
  drain();
  read_pages(100, 1 + CFG.frames);
endtask

// Reset, with or without traffic in flight. The host master leaves reset
// one cycle early, so its requests are presented while rga_top is still in
// reset and in the first cycle after it.
task automatic reset_test(bit traffic, bit early);
  longint unsigned not_ready_cycle;
  longint unsigned reset_end_cycle;
  logic [31:0] value;
  logic slverr;
  rga_read_txn early_read;
  rga_write_txn early_write;
  if (traffic) begin
    fork
      link_traffic(4000, 50, 0, 2 * CFG.frames, 70, 64, 5);
    join_none
    repeat (1500 + $urandom_range(1000)) @(posedge clk);
    disable fork;
    $display("reset: %0d reads and %0d writes in flight at the reset",
             u_axi.requests.reads_pending, u_axi.requests.writes_pending);
  end
  @(negedge clk);
  rst_n = 1'b0;
  master_rst_n = 1'b0;
  u_axi.drop_all();
  model.clear_all();
  model.init_done = 1'b0;
  repeat (10) @(negedge clk);
  master_rst_n = 1'b1;
  if (early) begin
    early_read  = u_axi.read(line_addr(3, 4), random_id());
    early_write = u_axi.write(line_addr(3, 5), random_id(), '1, '1);
  end
  @(negedge clk);
  rst_n = 1'b1;
  reset_end_cycle = u_axi.cycle;
  u_apb.read_now(REG_ID, value, slverr);
  if (slverr || value != ID_VALUE)
    fail($sformatf("ID reads %h in the first cycle after reset", value));
  check_reset_values();

  // Requests from the first cycle wait for READY, then get DECERR. The
  // register is sampled two cycles before each read returns, and cycles
  // are counted on the host master's clock count like the handshakes.
  not_ready_cycle = 0;
  reg_read(REG_STATUS, value);
  while (!value[STATUS_READY] && u_axi.cycle < reset_end_cycle + READY_CYCLES) begin
    not_ready_cycle = u_axi.cycle - 2;
    reg_read(REG_STATUS, value);
  end
  if (!value[STATUS_READY]) fail("STATUS.READY not set within its bound");
  else
    $display(
        "reset: STATUS.READY read set %0d cycles after reset (bound %0d)",
        u_axi.cycle - reset_end_cycle,
        READY_CYCLES
    );
  if (early) begin
    u_axi.wait_read(early_read);
    u_axi.wait_write(early_write);
    if (not_ready_cycle != 0 && (early_read.ar_cycle <= longint'(not_ready_cycle) ||
                                 early_write.aw_cycle <= longint'(not_ready_cycle))) begin
      fail("a request from the first cycle after reset was accepted before STATUS.READY");
    end
  end
  startup(host_pages);
  sample_pages(0, 2 * CFG.frames);
endtask

// Register reset values of the reduced build
task automatic check_reset_values();
  logic [11:0] offsets[10] = '{
      REG_BUILD,
      REG_CAPACITY_PAGES,
      REG_FRAMES,
      REG_MAP_ENTRIES,
      REG_MODE_CTRL,
      REG_MU_BLK,
      REG_FREE_FRAME_LOW,
      REG_HOST_PAGES,
      REG_SLAB_BASE,
      REG_INT_RAW
  };
  logic [31:0] expected[10];
  logic [31:0] value;
  logic [31:0] status;
  expected = '{
      32'(
      CFG.subchannels
      ) | 32'(
      CFG.compressors
      ) << 4 | 32'(
      CFG.lz4_decoders
      ) << 8 | 32'(
      CFG.deflate_decoders
      ) << 12 | 32'(
      CFG.deflate_lanes
      ) << 16,
      32'(HOST_PAGES),
      32'(CFG.frames),
      32'(CFG.map_entries),
      32'h20,
      32'h140,
      32'(CFG.frames / 8),
      32'(HOST_PAGES),
      32'(SLAB_BASE),
      32'h0
  };
  foreach (offsets[i]) begin
    reg_read(offsets[i], value);
    if (value != expected[i]) begin
      fail($sformatf("register %h reads %h after reset, expected %h", offsets[i], value, expected[i]
           ));
    end
  end
  reg_read(REG_STATUS, status);
  if (status[STATUS_INIT_DONE] || status[STATUS_CMD_BUSY]) begin
    fail($sformatf("STATUS reads %h after reset", status));
  end
endtask

// Final checks and the stripe dump for the reference checker
task automatic finish_test(string name);
  logic [31:0] fetches;
  logic [31:0] limit;
  logic [31:0] free;
  longint unsigned ecc_reads;
  drain();
  reg_read(REG_ERR_ECC_FETCH, fetches);
  ecc_reads = 0;
  for (int s = 0; s < N_SUB; s++) ecc_reads += ddr_ecc_reads[s];
  $display("ecc: %0d ECC-stripe reads, ERR_ECC_FETCH %0d (target 0 without faults)", ecc_reads,
           fetches);
  if (!faults_injected && (ecc_reads != 0 || fetches != 0)) fail("ECC stripes read without faults");
  // STATUS.IDLE does not cover deferred frees, so they get time to drain
  repeat (2000) @(posedge clk);
  dump_fd = $fopen($sformatf("%s.dump", run_name), "w");
  $fwrite(dump_fd, "C subchannels %0d\nC host_pages %0d\n", N_SUB, host_pages);
  for (int s = 0; s < N_SUB; s++) begin
    reg_read(REG_SLAB_LIMIT + 12'(4 * s), limit);
    reg_read(REG_FREE_STRIPES + 12'(4 * s), free);
    $fwrite(dump_fd, "C slab_limit %0d %0h\n", s, limit);

    // Slabs lost to an uncorrectable map-table or free-list stripe stay
    // out of the free count, so fault tests skip the accounting
    if (!faults_injected) $fwrite(dump_fd, "C free_stripes %0d %0d\n", s, free);
  end
  ddr_post_all(DDR_DUMP);
  ddr_post_all(DDR_TRACE_CLOSE);
  repeat (4) @(posedge clk);
  model.dump_expected(dump_fd);
  $fclose(dump_fd);
  errors += u_axi.errors + u_apb.errors;
  $display("%s: %0d reads, %0d writes, %0d cycles", name, u_axi.reads_completed,
           u_axi.writes_completed, cycle);
  $display("axi: oldest open request seen at %0d cycles, age limit %0d", u_axi.peak_age,
           u_axi.age_cycles);
  if (u_axi.requests.reads_pending != 0 || u_axi.requests.writes_pending != 0)
    fail("requests without a response");
  if (errors != 0) begin
    $display("%s: FAIL (%0d errors)", name, errors);
    $fatal(1);
  end
  $display("%s: PASS", name);
endtask

initial begin
  string name;
  string drain_name;
  longint unsigned run_pages;
  if (!$value$plusargs("TEST=%s", name)) name = "top_write_read";
  if (!$value$plusargs("DUMP=%s", run_name)) run_name = name;
  if ($value$plusargs("DRAIN=%s", drain_name)) drain_by_flush = (drain_name != "pressure");
  test_name = name;
  cycle_budget = test_budget(name);
  model = new(HOST_PAGES);
  u_axi.model = model;
  u_axi.requests.model = model;
  host_pages = HOST_PAGES;
  rst_n = 1'b1;
  master_rst_n = 1'b1;
  #1;
  rst_n = 1'b0;
  master_rst_n = 1'b0;
  repeat (5) @(negedge clk);
  rst_n = 1'b1;
  master_rst_n = 1'b1;
  ddr_post_all(DDR_TRACE_OPEN);

  // Out-of-range requests need a configured capacity below the address
  // space, and a slab limit may only be raised once init has run. On the
  // shipped builds +PAGES keeps init short.
  if (!$value$plusargs("PAGES=%d", run_pages)) run_pages = HOST_PAGES;
  if (name == "top_loaded_one_subchannel") begin
    startup_slab_areas = 1;
    startup(run_pages, WIDE_SLAB_STRIPES);
  end else begin
    startup(name == "top_axi_errors" ? run_pages / 2 : run_pages,
            (name == "top_capacity_exhausted" || name == "top_flush_slab_full") ?
                CAPACITY_TEST_STRIPES : SLAB_STRIPES);
  end
  if (errors + u_apb.errors != 0) begin
    $display("%s: FAIL (start-up did not complete)", name);
    $fatal(1);
  end
  case (name)
    "top_write_read": top_write_read();
    "top_partial_write": top_partial_write();
    "top_read_after_partial_write": top_read_after_partial_write();
    "top_write_waits_frame": top_write_waits_frame();
    "top_evict_write_race": top_evict_write_race();
    "top_map_thrash": top_map_thrash();
    "top_capacity_exhausted": top_capacity_exhausted();
    "top_backpressure": top_backpressure();
    "top_evict_pressure": top_evict_pressure();
    "top_axi_errors": top_axi_errors();
    "top_idle_latency": top_idle_latency();
    "top_loaded_latency": top_loaded_latency();
    "top_zero_range_during_evict": top_zero_range_during_evict();
    "top_same_line_order": top_same_line_order();
    "top_crc_stripe_boundary": top_crc_stripe_boundary();
    "top_fault_device_sweep": top_fault_device_sweep();
    "top_fault_misnamed_device": top_fault_misnamed_device();
    "top_fault_under_load": top_fault_under_load();
    "top_poisoned_page_write": top_poisoned_page_write();
    "top_poison_raw_page": top_poison_raw_page();
    "top_map_stripe_fault": top_map_stripe_fault();
    "top_scrub": top_scrub();
    "top_fill_starvation": top_fill_starvation();
    "top_commands": top_commands();
    "top_old_slab_read": top_old_slab_read();
    "top_poison_race": top_poison_race();
    "top_held_read_other_pages": top_held_read_other_pages();
    "top_deflate_single_symbol": top_deflate_single_symbol();
    "top_two_device_fault": top_two_device_fault();
    "top_fault_latency": top_fault_latency();
    "top_csr": top_csr();
    "top_flush_invalidate_idle": top_flush_invalidate_idle();
    "top_flush_under_traffic": top_flush_under_traffic();
    "top_flush_write_mid": top_flush_write_mid();
    "top_flush_evict_fill": top_flush_evict_fill();
    "top_zero_range_during_flush": top_zero_range_during_flush();
    "top_flush_slab_full": top_flush_slab_full();
    "top_reset_mid_command": top_reset_mid_command();
    "top_command_first_cycle": top_command_first_cycle();
    "top_flush_poison": top_flush_poison();
    "top_fault_campaign": top_fault_campaign();
    "top_fault_every_mode": top_fault_every_mode();
    "top_read_tag_reuse": top_read_tag_reuse();
    "top_init_half_write": top_init_half_write();
    "top_poison_during_flush": top_poison_during_flush();
    "top_deflate_idle_latency": top_deflate_idle_latency();
    "top_deflate_loaded": top_deflate_loaded();
    "top_deflate_traffic": top_deflate_traffic();
    "top_deflate_reset_mid_traffic": top_deflate_reset_mid_traffic();
    "top_zero_range_evict_race": top_zero_range_evict_race();
    "top_poison_raw_convert": top_poison_raw_convert();
    "top_free_stripes": top_free_stripes();
    "top_loaded_mixed": top_loaded_mixed();
    "top_fault_deflate4k": top_fault_deflate4k();
    "top_fault_log_device": top_fault_log_device();
    "top_loaded_crowded": top_loaded_crowded();
    "top_loaded_crowded_drawn": top_loaded_crowded_drawn();
    "top_loaded_one_subchannel": top_loaded_one_subchannel();
    "top_fault_lz4k_tail": top_fault_lz4k_tail();
    "top_fault_deflate4k_slab": top_fault_deflate4k_slab();
    "top_reset_alone": reset_test(1'b0, 1'b0);
    "top_reset_first_cycle": reset_test(1'b0, 1'b1);
    "top_reset_mid_traffic": reset_test(1'b1, 1'b1);
    default: fail($sformatf("unknown test %s", name));
  endcase
  finish_test(name);
  $finish;
end

`include "rga_top_tests_load.svh"
`include "rga_top_tests_fault.svh"
`include "rga_top_tests_command.svh"
`include "rga_top_tests_deflate.svh"
`include "rga_top_tests_campaign.svh"
`include "rga_top_tests_order.svh"
`include "rga_top_tests_fault_modes.svh"
`include "rga_top_tests_race.svh"
`include "rga_top_tests_page_ops.svh"
`include "rga_top_tests_mixed.svh"
`include "rga_top_tests_fault_cases.svh"
`include "rga_top_tests_crowd.svh"
`include "rga_top_tests_crowd_area.svh"
`include "rga_top_tests_fault_slab.svh"
