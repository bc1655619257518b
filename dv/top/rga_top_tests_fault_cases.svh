// Single-device fault cases

// Device 4 fails in the data stripe that holds the middle stored byte of a
// Deflate-4K page, so a read of line 35 or 60 decodes through the faulted
// segment. Each faulted read is compared with the clean read of the same
// line just before it, with ERASED_DEVICE naming the device and then not.
task automatic top_fault_deflate4k();
  int unsigned lines[2] = '{35, 60};
  int unsigned latency;
  int unsigned device;
  map_entry_t entry;
  longint unsigned stripe;
  longint clean;
  longint faulted;
  longint cycles;
  logic [31:0] count_before[5];
  logic [31:0] count_after[5];
  rga_read_txn txn;
  string what;
  latency = 40;
  device  = 4;
  set_latency(latency);
  deflate_settings(1'b0);
  mixed_write_page(0, STYLE_LETTERS, 7300);
  drain();
  entry = entry_of(0);
  if (entry.mode != MODE_DEFL_4K) begin
    fail($sformatf("page 0 stored as %s, not Deflate-4K", mode_name(entry.mode)));
    return;
  end
  stripe = entry.start_stripe + fault_target(entry, PLACE_MIDDLE) / STRIPE_BYTES;
  $display(
      "fault deflate4k: page 0 class %0d on subchannel %0d, data stripes %0d, fault on stripe %0d",
      entry.slab_class, entry.sub, data_stripe_count(entry), stripe - entry.start_stripe);
  timed_read(0, 0, cycles);
  faults_injected = 1'b1;

  for (int named = 1; named >= 0; named--) begin
    reg_write(REG_ERASED_DEVICE + 12'(4 * entry.sub), (named != 0) ? 32'h100 | device : 32'h0);
    foreach (lines[i]) begin
      timed_read(0, lines[i], clean);
      read_fault_counters(count_before);
      ddr_post(entry.sub, DDR_FLIP, stripe, 1, device_pattern(device));
      repeat (4) @(posedge clk);
      txn = u_axi.read(line_addr(0, lines[i]), random_id());
      u_axi.wait_read(txn);
      faulted = txn.r_cycle - txn.ar_cycle;
      clear_faults();
      wait_idle();
      read_fault_counters(count_after);
      what = $sformatf(
          "Deflate-4K line %0d, device %0d %s",
          lines[i],
          device,
          (named != 0) ? "named" : "not named"
      );
      $display(
          "figure: fault deflate4k %s: clean %0d, faulted %0d, extra %0d (bound L+48 %0d), ERR_CRC +%0d, ERR_CORRECTED +%0d",
          what, clean, faulted, faulted - clean, latency + 48, count_after[0] - count_before[0],
          count_after[1] - count_before[1]);
      if (txn.resp != RESP_OKAY) fail($sformatf("%s: response %0d, not OKAY", what, txn.resp));
      if (count_after[0] == count_before[0]) fail($sformatf("%s: no CRC failure counted", what));
      if (count_after[2] != count_before[2]) begin
        fail($sformatf("%s: uncorrectable segments counted", what));
      end
      if (faulted - clean > longint'(latency) + 48) begin
        fail($sformatf(
             "%s: faulted read took %0d cycles over its clean %0d, bound L+48 %0d",
             what,
             faulted - clean,
             clean,
             latency + 48
             ));
      end
    end
  end
  reg_write(REG_ERASED_DEVICE + 12'(4 * entry.sub), 32'h0);
  set_latency(LATENCY);
endtask

// Device 1 fails in every stripe of a raw page's slab, check stripes
// included. With four segments a chunk, line 22 lies in codewords 20 to 24,
// and codeword 20's check bytes sit on devices 0 and 1, so it fails blind
// while the others are corrected on device 1. The log entry of the
// correction must name device 1. Line 40 is read the same way.
task automatic top_fault_log_device();
  int unsigned lines[2] = '{22, 40};
  int unsigned corrections;
  map_entry_t entry;
  rga_read_txn txn;
  logic [31:0] count_before[5];
  logic [31:0] count_after[5];
  logic [31:0] info;
  string what;
  reg_write(REG_MODE_CTRL, 32'h20);
  write_page(0, KIND_RANDOM, 7400);
  drain();
  entry = entry_of(0);
  if (entry.mode != MODE_RAW || entry.seg_log2 != 2) begin
    fail($sformatf(
         "page 0 stored as %s with SEG_LOG2 %0d, not raw with 2",
         mode_name(
             entry.mode
         ),
         entry.seg_log2
         ));
    return;
  end
  void'(u_axi.read(line_addr(0, 0), random_id()));
  u_axi.wait_all();
  faults_injected = 1'b1;

  foreach (lines[i]) begin
    what = $sformatf("raw line %0d, device 1 in every stripe", lines[i]);
    reg_write(REG_LOG_CLEAR, 32'd1);
    read_fault_counters(count_before);
    for (longint unsigned k = 0; k < entry.slab_class; k++) begin
      ddr_post(entry.sub, DDR_FLIP, entry.start_stripe + k, 1, device_pattern(1));
    end
    repeat (4) @(posedge clk);
    txn = u_axi.read(line_addr(0, lines[i]), random_id());
    u_axi.wait_read(txn);
    clear_faults();
    wait_idle();
    read_fault_counters(count_after);
    for (int k = 0; k < LOG_ENTRIES; k++) begin
      reg_read(REG_LOG_INFO + 12'(8 * k), info);
      if (info[31]) begin
        $display("fault log device: %s: log entry %0d kind %0d, subchannel %0d, device %0d", what,
                 k, info[27:24], info[22:20], info[19:16]);
      end
    end
    check_fault_log(entry, 1, what, corrections);
    $display(
        "fault log device: %s: response %0d, ERR_CRC +%0d, ERR_CORRECTED +%0d, %0d corrections logged",
        what, txn.resp, count_after[0] - count_before[0], count_after[1] - count_before[1],
        corrections);
    if (txn.resp != RESP_OKAY) fail($sformatf("%s: response %0d, not OKAY", what, txn.resp));
    if (corrections == 0) fail($sformatf("%s: no correction in the error log", what));
  end
endtask
