// Fault-injection, poison and scrub tests

task automatic top_two_device_fault();
  rga_read_txn reads  [$];
  int unsigned slverr;
  slverr = 0;
  store_pages(20, 1, KIND_WORDS);
  void'(u_axi.read(line_addr(20, 63), random_id()));
  u_axi.wait_all();
  faults_injected = 1'b1;
  allow_poison_group(20);
  fault_page_data(20, device_pattern(2) | device_pattern(7));
  for (int line = 0; line < LINES_PER_PAGE; line++) begin
    reads.push_back(u_axi.read(line_addr(20, line), random_id()));
  end
  u_axi.wait_all();
  clear_faults();
  foreach (reads[i]) if (reads[i].resp == RESP_SLVERR) slverr++;
  if (slverr == 0) fail("two failed devices and no line poisoned");
  $display("fault: two devices, %0d of 64 reads returned SLVERR", slverr);
endtask

task automatic top_fault_latency();
  map_entry_t entry;
  longint clean;
  longint faulted;
  write_page(30, KIND_QUARTER_SELF, 30);
  drain();
  entry = entry_of(30);
  timed_read(30, 0, clean);
  timed_read(30, 20, clean);
  faults_injected = 1'b1;
  ddr_post(entry.sub, DDR_FAIL_DEVICE, 4, -1);
  timed_read(30, 20, faulted);
  ddr_post(entry.sub, DDR_CLEAR_FAULTS);
  $display(
      "fault: %s line 20, %0d cycles clean, %0d with a failed device, extra %0d (bound L+48 %0d)",
      mode_name(entry.mode), clean, faulted, faulted - clean, LATENCY + 48);
  if (faulted - clean > LATENCY + 48) fail("single-device fault over L+48");
endtask

// Fault helpers
function automatic stripe_data_t device_pattern(int unsigned device);
  /*verilator no_inline_task*/
  stripe_data_t mask;
  mask = '0;
  for (int b = 0; b < DEVICE_BYTES; b++) begin
    mask[8*(DEVICE_BYTES*device+b)+:8] = 8'($urandom_range(255, 1));
  end
  return mask;
endfunction

// Sticky read faults on every data stripe of a page's slab
task automatic fault_page_data(longint unsigned page, stripe_data_t mask);
  map_entry_t entry;
  longint unsigned data_count;
  entry = entry_of(page);
  data_count = data_stripe_count(entry);
  for (longint unsigned k = 0; k < data_count; k++) begin
    ddr_post(entry.sub, DDR_FLIP, entry.start_stripe + k, 1, mask);
  end
endtask

task automatic clear_faults();
  ddr_post_all(DDR_CLEAR_FAULTS);
  @(posedge clk);
endtask

task automatic store_pages(longint unsigned first, longint unsigned count, content_e kind);
  for (longint unsigned page = first; page < first + count; page++) begin
    write_page(page, kind, 31 * page);
  end
  drain();
endtask

// A map-table group's four pages may all turn poisoned, so none is predicted
function automatic void allow_poison_group(longint unsigned page);
  longint unsigned first;
  first = page - page % MAP_ENTRIES_PER_STRIPE;
  for (longint unsigned p = first; p < first + MAP_ENTRIES_PER_STRIPE; p++) begin
    model.poison_allowed[p] = 1'b1;
    model.touched[p] = 1'b1;
  end
endfunction

// Each device failed in turn, without and with ERASED_DEVICE
task automatic top_fault_device_sweep();
  content_e kinds[5] = '{KIND_SPARSE, KIND_QUARTER_SELF, KIND_WORDS, KIND_RANDOM, KIND_REPEATED};
  foreach (kinds[k]) store_pages(8 * k, 2, kinds[k]);
  faults_injected = 1'b1;
  for (int named = 0; named < 2; named++) begin
    for (int device = 0; device < DEVICES; device++) begin
      for (int s = 0; s < N_SUB; s++) begin
        ddr_post(s, DDR_FAIL_DEVICE, device, -1);
        if (named != 0) reg_write(REG_ERASED_DEVICE + 12'(4 * s), 32'h100 | device);
      end
      foreach (kinds[k]) read_pages(8 * k, 2);
      clear_faults();
      for (int s = 0; s < N_SUB; s++) reg_write(REG_ERASED_DEVICE + 12'(4 * s), 32'h0);
      command(CMD_INVALIDATE);
    end
  end
endtask

// A transient error on one device and a failed second device in one job
task automatic top_fault_misnamed_device();
  map_entry_t entry;
  store_pages(44, 1, KIND_WORDS);
  void'(u_axi.read(line_addr(44, 63), random_id()));
  u_axi.wait_all();
  entry = entry_of(44);
  faults_injected = 1'b1;
  ddr_post(entry.sub, DDR_FLIP, entry.start_stripe, 0, device_pattern(1));
  ddr_post(entry.sub, DDR_FAIL_DEVICE, 6, -1);
  read_pages(44, 1);
  clear_faults();
endtask

// A failed device while reads hold every credit
task automatic top_fault_under_load();
  store_pages(0, 16, KIND_WORDS);
  faults_injected = 1'b1;
  ddr_post_all(DDR_FAIL_DEVICE, 3, -1);
  link_traffic(3000, 100, 0, 16, 100, 256, 0);
  u_axi.wait_all();
  clear_faults();
endtask

// Whole-line and partial writes to a poisoned page, then every line
task automatic top_poisoned_page_write();
  rga_read_txn reads[$];
  int unsigned poisoned_reads;
  poisoned_reads = 0;
  store_pages(60, 1, KIND_WORDS);
  void'(u_axi.read(line_addr(60, 63), random_id()));
  u_axi.wait_all();
  faults_injected = 1'b1;
  allow_poison_group(60);
  fault_page_data(60, device_pattern(2) | device_pattern(7));
  read_pages(60, 1);
  clear_faults();
  wait_idle();
  for (int line = 0; line < 8; line++) begin
    void'(u_axi.write(line_addr(60, line), random_id(), content_line(KIND_RANDOM, 60, line), '1));
  end
  for (int line = 8; line < 16; line++) begin
    void'(u_axi.write(
        line_addr(
            60, line
        ),
        random_id(),
        content_line(
            KIND_RANDOM, 61, line
        ),
        64'h0000_0000_0000_ffff
    ));
  end
  drain();
  for (int line = 0; line < LINES_PER_PAGE; line++) begin
    reads.push_back(u_axi.read(line_addr(60, line), random_id()));
  end
  u_axi.wait_all();
  foreach (reads[i]) begin
    if (reads[i].resp == RESP_SLVERR) poisoned_reads++;
    if (i >= 8 && reads[i].resp != RESP_SLVERR) begin
      fail($sformatf("poisoned line %0d reads back OKAY", i));
    end
  end
  if (poisoned_reads == 0) fail("poisoned page reads back without any SLVERR");
  $display("poison: %0d of 64 lines still poisoned after 8 whole-line writes", poisoned_reads);

  // The page is now raw with a line-poison mask. Its next eviction fills
  // the frame through the mask, so only the line written whole is cleared.
  if (!entry_of(60).poison || entry_of(60).mode != MODE_RAW) begin
    fail("partly poisoned page not stored raw with a line-poison mask");
  end
  void'(u_axi.write(line_addr(60, 20), random_id(), content_line(KIND_RANDOM, 62, 20), '1));
  void'(u_axi.write(
      line_addr(60, 30), random_id(), content_line(KIND_RANDOM, 62, 30), 64'h0000_0000_ffff_0000
  ));
  drain();
  reads.delete();
  poisoned_reads = 0;
  for (int line = 0; line < LINES_PER_PAGE; line++) begin
    reads.push_back(u_axi.read(line_addr(60, line), random_id()));
  end
  u_axi.wait_all();
  foreach (reads[i]) begin
    if (reads[i].resp == RESP_SLVERR) poisoned_reads++;
    if ((i < 8 || i == 20) && reads[i].resp != RESP_OKAY) begin
      fail($sformatf("line %0d written whole reads back poisoned", i));
    end
    if (i >= 8 && i != 20 && reads[i].resp != RESP_SLVERR) begin
      fail($sformatf("poisoned line %0d reads back OKAY after a fill", i));
    end
  end
  $display("poison: %0d of 64 lines poisoned after a fill through the mask", poisoned_reads);
endtask

// An uncorrectable segment of a raw page, then a fault on its line mask
task automatic top_poison_raw_page();
  map_entry_t  entry;
  rga_read_txn reads [$];
  store_pages(70, 1, KIND_RANDOM);
  void'(u_axi.read(line_addr(70, 63), random_id()));
  u_axi.wait_all();
  entry = entry_of(70);
  if (entry.mode != MODE_RAW) fail($sformatf("random page stored as %s", mode_name(entry.mode)));
  faults_injected = 1'b1;
  allow_poison_group(70);
  for (int k = 0; k < 3; k++) begin
    ddr_post(entry.sub, DDR_FLIP, entry.start_stripe + k, 1, device_pattern(0) | device_pattern(5));
  end
  void'(u_axi.read(line_addr(70, 0), random_id()));
  u_axi.wait_all();
  wait_idle();
  clear_faults();
  drain();
  for (int line = 0; line < LINES_PER_PAGE; line++) begin
    reads.push_back(u_axi.read(line_addr(70, line), random_id()));
  end
  u_axi.wait_all();
  for (int line = 16; line < LINES_PER_PAGE; line++) begin
    if (reads[line].resp != RESP_OKAY) fail($sformatf("raw page line %0d poisoned", line));
  end

  // The mask sits at expanded byte 4112, in data stripe 51
  entry = entry_of(70);
  ddr_post(entry.sub, DDR_FLIP, entry.start_stripe + 51, 0, device_pattern(4));
  read_pages(70, 1);
endtask

// Correctable and uncorrectable faults on a map-table stripe
task automatic top_map_stripe_fault();
  longint unsigned group;
  logic [31:0] corrected;
  stripe_data_t mask;
  store_pages(80, 1, KIND_WORDS);
  group = 80 / MAP_ENTRIES_PER_STRIPE;
  faults_injected = 1'b1;
  ddr_post(group % N_SUB, DDR_FLIP, group / N_SUB, 0, device_pattern(2));
  read_pages(80, 1);
  reg_read(REG_ERR_INLINE_CORRECTED, corrected);
  if (corrected == 0) fail("a corrected map-table stripe is not counted");
  command(CMD_INVALIDATE);
  allow_poison_group(80);
  mask = device_pattern(1) | device_pattern(3) | device_pattern(8);
  ddr_post(group % N_SUB, DDR_FLIP, group / N_SUB, 1, mask);
  read_pages(80, 1);
  clear_faults();
  void'(u_axi.write(line_addr(81, 0), random_id(), content_line(KIND_RANDOM, 81, 0), '1));
  read_pages(81, 1);
endtask

// Stored data corrupted in DRAM, repaired by patrol scrub under host traffic
task automatic top_scrub();
  map_entry_t entry;
  logic [31:0] corrected;
  store_pages(0, 8, KIND_WORDS);
  faults_injected = 1'b1;
  entry = entry_of(1);
  ddr_post(entry.sub, DDR_CORRUPT, entry.start_stripe, 0, device_pattern(5));
  entry = entry_of(2);
  ddr_post(entry.sub, DDR_CORRUPT, entry.start_stripe + entry.slab_class - 1, 0, device_pattern(0));
  reg_write(REG_SCRUB_INTERVAL, 32'd64);
  link_traffic(3000, 70, 8, 16, 100, 32, 20);

  // One patrol over every page at 64 cycles a step
  repeat (80 * host_pages) @(posedge clk);
  reg_write(REG_SCRUB_INTERVAL, 32'd0);
  reg_read(REG_ERR_CORRECTED, corrected);
  $display("scrub: ERR_CORRECTED %0d", corrected);
  if (corrected == 0) fail("scrub corrected nothing");
  read_pages(0, 8);
endtask
