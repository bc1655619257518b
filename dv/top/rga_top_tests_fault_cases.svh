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
