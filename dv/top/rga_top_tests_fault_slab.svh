// One device failed in every stripe of a large slab

// Sticky flips of one device on every stripe of the page's slab, data and
// check stripes alike
task automatic fail_device_in_slab(map_entry_t entry, int unsigned device);
  stripe_data_t mask;
  mask = device_pattern(device);
  for (longint unsigned k = 0; k < entry.slab_class; k++) begin
    ddr_post(entry.sub, DDR_FLIP, entry.start_stripe + k, 1, mask);
  end
  @(posedge clk);
endtask

// One line read clean and then with `device` failed in every stripe of
// the slab. The faulted read must return the model's data with OKAY,
// count a CRC failure and no uncorrectable segment, and add at most
// L + 48 cycles to the clean read just before it.
task automatic slab_fault_read(longint unsigned page, map_entry_t entry, int unsigned line,
                               int unsigned device, bit named, string what_prefix,
                               output longint extra);
  rga_read_txn txn;
  logic [31:0] count_before[5];
  logic [31:0] count_after[5];
  longint clean;
  longint faulted;
  string what;
  what = $sformatf("%s line %0d, device %0d %s", what_prefix, line, device,
                   named ? "named" : "not named");
  timed_read(page, line, clean);
  read_fault_counters(count_before);
  fail_device_in_slab(entry, device);
  repeat (4) @(posedge clk);
  txn = u_axi.read(line_addr(page, line), random_id());
  u_axi.wait_read(txn);
  faulted = txn.r_cycle - txn.ar_cycle;
  clear_faults();
  wait_idle();
  read_fault_counters(count_after);
  extra = faulted - clean;
  $display(
      "figure: %s: clean %0d, faulted %0d, extra %0d (bound L+48 %0d), ERR_CRC +%0d, ERR_CORRECTED +%0d, AR cycle %0d, R cycle %0d",
      what, clean, faulted, extra, LATENCY + 48, count_after[0] - count_before[0],
      count_after[1] - count_before[1], txn.ar_cycle, txn.r_cycle);
  if (txn.resp != RESP_OKAY) fail($sformatf("%s: response %0d, not OKAY", what, txn.resp));
  if (count_after[0] == count_before[0]) fail($sformatf("%s: no CRC failure counted", what));
  if (count_after[2] != count_before[2])
    fail($sformatf("%s: uncorrectable segments counted", what));
  if (count_after[4] != count_before[4]) fail($sformatf("%s: a page was poisoned", what));
  if (extra > longint'(LATENCY) + 48) begin
    fail($sformatf(
         "%s: faulted read took %0d cycles over its clean %0d, bound L+48 %0d (ID %0h, AR cycle %0d, R cycle %0d)",
         what,
         extra,
         clean,
         LATENCY + 48,
         txn.id,
         txn.ar_cycle,
         txn.r_cycle
         ));
  end
endtask

// Late lines of an LZ4-4K page of 34 or more data stripes, with each
// device failed in every stripe of the slab, not named in ERASED_DEVICE
// and then named. +FAULT_DEVICES=n sweeps devices 0 to n-1 (10).
task automatic top_fault_lz4k_tail();
  int unsigned lines[5] = '{63, 62, 58, 50, 41};
  int unsigned devices;
  int unsigned measured;
  longint extra;
  longint worst[int unsigned];
  longint unsigned page;
  map_entry_t entry;
  longint cycles;
  if (!$value$plusargs("FAULT_DEVICES=%d", devices)) devices = DEVICES;
  if (devices > DEVICES) devices = DEVICES;
  if (LATENCY != 40) fail($sformatf("L is %0d, the bound here is for L = 40", LATENCY));
  set_latency(LATENCY);

  // First candidate stored LZ4-4K with enough data stripes
  mixed_mode_settings(32'h20, 32'h0);
  for (longint unsigned k = 0; k < 4; k++) crowd_write_far_page(k, 8400 + int'(k));
  drain();
  page = 4;
  for (longint unsigned k = 0; k < 4; k++) begin
    entry = entry_of(k);
    $display("fault lz4k tail: page %0d stored as %s, class %0d, %0d data stripes, subchannel %0d",
             k, mode_name(entry.mode), entry.slab_class, data_stripe_count(entry), entry.sub);
    if (page == 4 && entry.mode == MODE_LZ4_4K && data_stripe_count(entry) >= CROWD_MIN_STRIPES)
      page = k;
  end
  if (page == 4) begin
    fail($sformatf("no candidate stored LZ4-4K with %0d or more data stripes", CROWD_MIN_STRIPES));
    return;
  end
  entry = entry_of(page);
  timed_read(page, 0, cycles);
  faults_injected = 1'b1;

  measured = 0;
  foreach (lines[i]) worst[lines[i]] = 0;
  for (int named = 0; named < 2; named++) begin
    for (int unsigned device = 0; device < devices; device++) begin
      reg_write(REG_ERASED_DEVICE + 12'(4 * entry.sub), (named != 0) ? 32'h100 | device : 32'h0);
      foreach (lines[i]) begin
        slab_fault_read(page, entry, lines[i], device, named != 0, $sformatf(
                        "fault lz4k tail LZ4-4K page %0d", page), extra);
        measured++;
        if (extra > worst[lines[i]]) worst[lines[i]] = extra;
      end
    end
  end
  reg_write(REG_ERASED_DEVICE + 12'(4 * entry.sub), 32'h0);
  foreach (worst[line]) begin
    $display("figure: fault lz4k tail line %0d: worst extra %0d over %0d devices (bound L+48 %0d)",
             line, worst[line], devices, LATENCY + 48);
  end
  if (measured != 2 * devices * 5 || devices < 3) begin
    fail($sformatf("fault lz4k tail: %0d faulted reads measured over %0d devices", measured, devices
         ));
  end
endtask

// Lines 0, 1 and 63 of a Deflate-4K page with each device failed in
// every stripe of the slab, ERASED_DEVICE not set
task automatic top_fault_deflate4k_slab();
  int unsigned lines[3] = '{0, 1, 63};
  int unsigned devices;
  int unsigned measured;
  longint extra;
  longint worst[int unsigned];
  int unsigned worst_device[int unsigned];
  map_entry_t entry;
  longint cycles;
  if (!$value$plusargs("FAULT_DEVICES=%d", devices)) devices = DEVICES;
  if (devices > DEVICES) devices = DEVICES;
  if (LATENCY != 40) fail($sformatf("L is %0d, the bound here is for L = 40", LATENCY));
  set_latency(LATENCY);
  deflate_settings(1'b0);
  mixed_write_page(0, STYLE_LETTERS, 7300);
  drain();
  entry = entry_of(0);
  $display("fault deflate4k slab: page 0 stored as %s, class %0d, %0d data stripes, subchannel %0d",
           mode_name(entry.mode), entry.slab_class, data_stripe_count(entry), entry.sub);
  if (entry.mode != MODE_DEFL_4K) begin
    fail($sformatf("page 0 stored as %s, not Deflate-4K", mode_name(entry.mode)));
    return;
  end
  timed_read(0, 0, cycles);
  faults_injected = 1'b1;
  reg_write(REG_ERASED_DEVICE + 12'(4 * entry.sub), 32'h0);

  measured = 0;
  foreach (lines[i]) worst[lines[i]] = -1;
  for (int unsigned device = 0; device < devices; device++) begin
    foreach (lines[i]) begin
      slab_fault_read(0, entry, lines[i], device, 1'b0, "fault deflate4k slab Deflate-4K page 0",
                      extra);
      measured++;
      if (extra > worst[lines[i]]) begin
        worst[lines[i]] = extra;
        worst_device[lines[i]] = device;
      end
    end
  end
  foreach (worst[line]) begin
    $display(
        "figure: fault deflate4k slab line %0d: worst extra %0d (device %0d) over %0d devices (bound L+48 %0d)",
        line, worst[line], worst_device[line], devices, LATENCY + 48);
  end
  if (measured != 3 * devices || devices < 3) begin
    fail($sformatf(
         "fault deflate4k slab: %0d faulted reads measured over %0d devices", measured, devices));
  end
  fault_mode_settings(MODE_RAW);
endtask
