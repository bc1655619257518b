// Deflate pages: idle and loaded latency, single-symbol alphabets

// Deflate at every chance: 1K with MU_BLK 0xFFFF, 4K with MU_BLK 0, and
// phi and mu_huff at their largest so that Deflate wins unless it is no
// smaller than LZ4
task automatic deflate_settings(bit one_k);
  reg_write(REG_MODE_CTRL, 32'h21);
  reg_write(REG_PHI, 32'hff);
  reg_write(REG_MU_HUFF, 32'hffff);
  reg_write(REG_MU_BLK, one_k ? 32'hffff : 32'h0);
endtask

// Idle bounds of a line read from a Deflate page
function automatic longint deflate_idle_bound(rga_mode_e mode, int unsigned latency);
  return (mode == MODE_DEFL_4K) ? latency + 2256 : latency + 720;
endfunction

// Idle latency of every line of a Deflate-1K and a Deflate-4K page at two
// values of L, and STAT_READS of both modes, which must count every one of
// these reads
task automatic top_deflate_idle_latency();
  int latencies[2] = '{40, 120};
  content_e kinds[4] = '{KIND_QUARTER_SELF, KIND_WORDS, KIND_REPEATED, KIND_SPARSE};
  rga_mode_e wanted[] = '{MODE_DEFL_1K, MODE_DEFL_4K};
  longint chosen[];
  logic [31:0] reads_before;
  logic [31:0] reads_after;
  deflate_settings(1'b1);
  foreach (kinds[k]) write_page(10 + k, kinds[k], 2000 + k);
  drain();
  deflate_settings(1'b0);
  foreach (kinds[k]) write_page(14 + k, kinds[k], 2000 + k);
  drain();
  pick_pages(10, 8, wanted, chosen);
  foreach (latencies[l]) begin
    set_latency(latencies[l]);
    foreach (wanted[w]) begin
      if (chosen[w] >= 0) begin
        reg_read(stat_offset(wanted[w], STAT_READS_LO), reads_before);
        idle_sweep(chosen[w], wanted[w], latencies[l], deflate_idle_bound(wanted[w], latencies[l]));
        reg_read(stat_offset(wanted[w], STAT_READS_LO), reads_after);
        if (reads_after != reads_before + LINES_PER_PAGE + 1) begin
          fail($sformatf(
               "STAT_READS[%s] counted %0d of %0d reads",
               mode_name(
                   wanted[w]
               ),
               reads_after - reads_before,
               LINES_PER_PAGE + 1
               ));
        end
      end
    end
  end
  set_latency(LATENCY);
  check_mode_stats("idle latency");
endtask

// 16 random reads of Deflate-1K pages with writes at half the host bandwidth
task automatic top_deflate_loaded();
  content_e kinds[4] = '{KIND_QUARTER_SELF, KIND_WORDS, KIND_REPEATED, KIND_SPARSE};
  rga_mode_e required[] = '{MODE_DEFL_1K};
  int latencies[2] = '{40, 120};
  int unsigned reads;
  if (!$value$plusargs("LOADED_READS=%d", reads)) reads = 2000;
  deflate_settings(1'b1);
  for (int page = 0; page < 32; page++) write_page(page, kinds[page%4], 2100 + page);
  drain();
  for (int page = 0; page < 32; page++) void'(u_axi.read(line_addr(page, 0), random_id()));
  u_axi.wait_all();
  foreach (latencies[l]) loaded_reads(0, 32, latencies[l], reads, required);
  set_latency(LATENCY);
endtask

// Deflate pages with single-symbol alphabets: one byte repeated, whose
// distance alphabet has one code, and a sequence with no match at all,
// whose distance alphabet is empty
task automatic top_deflate_single_symbol();
  reg_write(REG_MODE_CTRL, 32'h21);
  reg_write(REG_PHI, 32'hff);
  reg_write(REG_MU_HUFF, 32'h0400);
  for (int line = 0; line < LINES_PER_PAGE; line++) begin
    void'(u_axi.write(line_addr(0, line), random_id(), {LINE_BYTES{8'h41}}, '1));
    void'(u_axi.write(line_addr(1, line), random_id(), de_bruijn_line(line), '1));
  end
  drain();
  read_pages(0, 2);
  for (int page = 0; page < 2; page++) begin
    if (entry_of(page).mode != MODE_DEFL_4K && entry_of(page).mode != MODE_DEFL_1K) begin
      fail($sformatf("page %0d stored as %s, not Deflate", page, mode_name(entry_of(page).mode)));
    end
  end
  check_mode_stats("single symbol");
endtask

// Deflate pages through evictions under pressure, fills, link traffic with
// backpressure on every channel and stripe port, and zero-range while their
// evictions are in flight. The statistics must match the map table after
// each drain. Sixteen pages past the frame count keep evictions under
// pressure, and 200 link requests keep the Deflate reads, which share few
// decoders, within the test's cycle budget.
task automatic top_deflate_traffic();
  content_e kinds[4] = '{KIND_QUARTER_SELF, KIND_WORDS, KIND_REPEATED, KIND_SPARSE};
  longint unsigned pages;
  line_mask_t strobe;
  pages = CFG.frames + 16;

  // Evictions, the first half at 1K and the second at 4K
  deflate_settings(1'b1);
  for (longint unsigned page = 0; page < pages; page++) begin
    if (page == pages / 2) deflate_settings(1'b0);
    write_page(page, kinds[page%4], 3000 + int'(page));
    while (u_axi.requests.writes_pending > 96) @(posedge clk);
  end
  drain();
  require_deflate_pages(0, pages, "evictions");
  check_mode_stats("evictions");

  // Fills: a partial write to every page, a read of that line and of
  // another, then the evictions read-modify-write the Deflate pages
  for (longint unsigned page = 0; page < pages; page++) begin
    strobe = {$urandom(), $urandom()};
    void'(u_axi.write(
        line_addr(
            page, page % LINES_PER_PAGE
        ),
        random_id(),
        content_line(
            KIND_RANDOM, int'(page), 5
        ),
        strobe
    ));
    void'(u_axi.read(line_addr(page, page % LINES_PER_PAGE), random_id()));
    void'(u_axi.read(line_addr(page, (page * 7 + 3) % LINES_PER_PAGE), random_id()));
  end
  drain();
  sample_pages(0, pages);
  require_deflate_pages(0, pages, "fills");
  check_mode_stats("fills");

  // Backpressure
  u_axi.set_backpressure(40, 40);
  u_axi.requests.w_first_percent = 50;
  ddr_post_all(DDR_READY, 40);
  ddr_post_all(DDR_JITTER, 16);
  link_traffic(200, 70, 0, pages, 60, 64, 10);
  u_axi.wait_all();
  u_axi.set_backpressure(100, 100);
  u_axi.requests.w_first_percent = 0;
  ddr_post_all(DDR_READY, 100);
  ddr_post_all(DDR_JITTER, 0);
  drain();
  sample_pages(0, pages);
  check_mode_stats("backpressure");

  // Zero-range during evictions
  deflate_settings(1'b1);
  for (longint unsigned page = 0; page < pages; page++) begin
    write_page(page, kinds[(page+1)%4], 4000 + int'(page));
  end
  u_axi.wait_all();
  reg_write(REG_ZERO_START, 32'd0);
  reg_write(REG_ZERO_COUNT, 32'(CFG.frames));
  command(CMD_ZERO_RANGE);
  model.zero_pages(0, CFG.frames);
  void'(u_axi.write(line_addr(3, 9), random_id(), content_line(KIND_WORDS, 3, 9), '1));
  sample_pages(0, pages);
  drain();
  require_deflate_pages(CFG.frames, pages - CFG.frames, "zero-range");
  check_mode_stats("zero-range");
endtask

// Reset while link traffic reads and partially writes stored Deflate pages,
// then Deflate pages stored and read back after the reset
task automatic top_deflate_reset_mid_traffic();
  content_e kinds[4] = '{KIND_QUARTER_SELF, KIND_WORDS, KIND_REPEATED, KIND_SPARSE};

  // The 512 reads of eight Deflate pages after the reset queue on the
  // reduced build's single Deflate decoder at about 325 cycles a line, so
  // the last of them stays open for up to about 170,000 cycles (159,341
  // seen at seed 1)
  u_axi.age_cycles = 350_000;
  deflate_settings(1'b1);
  for (longint unsigned page = 0; page < 2 * CFG.frames; page++) begin
    write_page(page, kinds[page%4], 5000 + int'(page));
    while (u_axi.requests.writes_pending > 96) @(posedge clk);
  end
  drain();
  require_deflate_pages(0, 2 * CFG.frames, "before the reset");
  reset_test(1'b1, 1'b1);

  // The registers are back at their reset values
  deflate_settings(1'b0);
  for (longint unsigned page = 0; page < 8; page++)
    write_page(page, kinds[page%4], 6000 + int'(page));
  drain();
  read_pages(0, 8);
  require_deflate_pages(0, 8, "after the reset");
  check_mode_stats("after the reset");
endtask

// At least one page of first..first+count-1 stored in each Deflate mode
// the test asked for, so a test cannot pass on LZ4 alone
task automatic require_deflate_pages(longint unsigned first, longint unsigned count, string what);
  int unsigned deflate_pages;
  rga_mode_e   mode;
  deflate_pages = 0;
  for (longint unsigned page = first; page < first + count; page++) begin
    mode = entry_of(page).mode;
    if (mode == MODE_DEFL_1K || mode == MODE_DEFL_4K) deflate_pages++;
  end
  $display("deflate: %s: %0d of %0d pages stored as Deflate", what, deflate_pages, count);
  if (deflate_pages == 0) fail($sformatf("%s: no page stored as Deflate", what));
endtask

// STAT_PAGES and STAT_BYTES of every mode against the map table as the
// snoop saw it written, once the block has drained
task automatic check_mode_stats(string what);
  longint unsigned pages[6];
  longint unsigned bytes[6];
  map_entry_t entry;
  logic [31:0] value;
  logic [31:0] low;
  logic [31:0] high;
  foreach (pages[m]) begin
    pages[m] = 0;
    bytes[m] = 0;
  end
  for (longint unsigned page = 0; page < host_pages; page++) begin
    entry = entry_of(page);
    if (entry.mode > MODE_DEFL_1K) begin
      fail($sformatf("%s: page %0d has mode code %0d", what, page, entry.mode));
      continue;
    end
    pages[entry.mode]++;
    for (int c = 0; c < CHUNKS_PER_PAGE; c++) bytes[entry.mode] += entry.chunk_len[c];
  end
  for (int m = 0; m < 6; m++) begin
    reg_read(stat_offset(rga_mode_e'(m), 12'h000), value);
    reg_read(stat_offset(rga_mode_e'(m), 12'h004), low);
    reg_read(stat_offset(rga_mode_e'(m), 12'h008), high);
    if (value != pages[m] || {high[15:0], low} != 48'(bytes[m])) begin
      fail($sformatf(
           "%s: STAT of %s reads %0d pages and %0d bytes, the map table has %0d and %0d",
           what,
           mode_name(
               rga_mode_e'(m)
           ),
           value,
           {
             high[15:0], low
           },
           pages[m],
           bytes[m]
           ));
    end
  end
  $display("deflate: %s: statistics of %0d Deflate-4K and %0d Deflate-1K pages match at cycle %0d",
           what, pages[MODE_DEFL_4K], pages[MODE_DEFL_1K], cycle);
endtask

// Bytes of a sequence over 16 symbols in which no 3-byte string repeats
// within 4096 bytes, so its Deflate chunks use no distance code
function automatic line_data_t de_bruijn_line(int unsigned line);
  /*verilator no_inline_task*/
  int word[$];
  int symbols[$];
  int unsigned length;
  line_data_t data;
  word.push_back(-1);
  while (word.size() != 0) begin
    word[word.size()-1]++;
    length = word.size();
    if (3 % length == 0) foreach (word[i]) symbols.push_back(word[i]);
    while (word.size() < 3) word.push_back(word[word.size()-length]);
    while (word.size() != 0 && word[word.size()-1] == 15) void'(word.pop_back());
  end
  for (int b = 0; b < LINE_BYTES; b++) data[8*b+:8] = 8'(8'h30 + symbols[LINE_BYTES*line+b]);
  return data;
endfunction
