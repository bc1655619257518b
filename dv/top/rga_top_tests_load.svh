// Loaded-latency tests: a write load at half the host bandwidth with reads outstanding

// Host write load for the loaded tests: whole pages of a pool, one line
// every other cycle on average. At most WRITE_BACKLOG writes wait for their
// AW, so AWVALID stays high while the block back-pressures and little is
// left to drain once the load stops.
localparam int unsigned WRITE_BACKLOG = 64;
localparam longint unsigned LOAD_POOL_FIRST = 64;
bit write_load_on = 1'b0;
bit write_load_enabled = 1'b1;
longint unsigned load_pages_started = 0;
rga_write_txn load_writes[$];

task automatic write_load(longint unsigned first_page, longint unsigned pages);
  longint unsigned page;
  int unsigned line;
  page = 0;
  line = 0;
  while (write_load_on) begin
    if ($urandom_range(1) == 0 && u_axi.requests.aw_queue.size() < WRITE_BACKLOG) begin
      load_writes.push_back(u_axi.write(
                            line_addr(
                                first_page + page, line
                            ),
                            random_id(),
                            content_line(
                                content_e'(1 + page % (CONTENT_KINDS - 1)),
                                700 + int'(load_pages_started),
                                line
                            ),
                            '1
                            ));
      if (line == 0) load_pages_started++;
      line++;
      if (line == LINES_PER_PAGE) begin
        line = 0;
        page = (page + 1) % pages;
      end
    end
    @(posedge clk);
  end
endtask

// 16 reads kept outstanding over first..first+count-1 at one value of L.
// The write load starts first and runs until every measured read is back.
// Before the first read it has filled every frame and started frames + 8
// pages, so evictions run for the whole measurement. Each read takes an ID
// that no open read holds, so the port's per-ID order never holds a read
// behind an older one and the figure is the block's own latency.
task automatic loaded_reads(longint unsigned first, longint unsigned count, int unsigned latency,
                            int unsigned reads, rga_mode_e required[]);
  rga_read_txn measured[$];
  rga_read_txn open_reads[$];
  rga_read_txn txn;
  logic [15:0] busy_ids;
  int unsigned id_start;
  axi_id_t id;
  longint worst[rga_mode_e];
  longint total[rga_mode_e];
  longint counted[rga_mode_e];
  rga_mode_e mode;
  longint cycles;
  longint unsigned start;
  longint unsigned stop;
  longint unsigned accepted;
  longint unsigned warm_pages;
  longint bound;
  logic [31:0] free_frames;
  logic [31:0] low;
  int unsigned issued;

  set_latency(latency);
  reg_read(REG_FREE_FRAME_LOW, low);
  load_writes.delete();
  warm_pages = load_pages_started + CFG.frames + 8;
  write_load_on = write_load_enabled;
  if (write_load_enabled) begin
    fork
      write_load(LOAD_POOL_FIRST, 4 * CFG.frames);
    join_none

    // Warm-up
    start = cycle;
    do begin
      repeat (64) @(posedge clk);
      reg_read(REG_FREE_FRAMES, free_frames);
    end while ((load_pages_started < warm_pages || free_frames > low) &&
               cycle - start < 400 * (CFG.frames + 8));
    $display("loaded: L %0d, warm-up %0d cycles, %0d free frames (low-water mark %0d)", latency,
             cycle - start, free_frames, low);
  end else begin
    repeat (64) @(posedge clk);
    $display("loaded: L %0d, no write load", latency);
  end

  // Measurement
  start  = cycle;
  issued = 0;
  while (issued < reads) begin
    for (int i = open_reads.size() - 1; i >= 0; i--) begin
      if (open_reads[i].done) open_reads.delete(i);
    end
    if (u_axi.reads_outstanding + u_axi.requests.ar_queue.size() < 16) begin
      busy_ids = '0;
      foreach (open_reads[i]) busy_ids[4'(open_reads[i].id)] = 1'b1;
      id_start = $urandom_range(15);
      id = axi_id_t'(id_start);
      for (int k = 15; k >= 0; k--) begin
        if (!busy_ids[4'((id_start+k)%16)]) id = axi_id_t'((id_start + k) % 16);
      end
      txn = u_axi.read(
          line_addr(first + $urandom_range(count - 1), $urandom_range(LINES_PER_PAGE - 1)), id);
      measured.push_back(txn);
      open_reads.push_back(txn);
      issued++;
    end
    @(posedge clk);
  end
  foreach (measured[i]) u_axi.wait_read(measured[i]);
  stop = cycle;
  write_load_on = 1'b0;
  wait fork;
  u_axi.wait_all();

  accepted = 0;
  foreach (load_writes[i]) begin
    if (load_writes[i].aw_cycle >= longint'(start) && load_writes[i].aw_cycle <= longint'(stop)) begin
      accepted++;
    end
  end
  $display("loaded: L %0d, %0d writes accepted in %0d cycles (%0.3f a cycle, offered 0.5)",
           latency, accepted, stop - start, real'(accepted) / real'(stop - start));

  foreach (measured[i]) begin
    txn = measured[i];
    mode = entry_of(txn.addr >> PAGE_OFFSET_WIDTH).mode;
    cycles = txn.r_cycle - txn.ar_cycle;
    if (!counted.exists(mode)) begin
      counted[mode] = 0;
      total[mode]   = 0;
      worst[mode]   = 0;
    end
    counted[mode]++;
    total[mode] += cycles;
    if (cycles > worst[mode]) worst[mode] = cycles;
  end
  foreach (required[r]) begin
    if (!counted.exists(required[r])) begin
      fail($sformatf("no %s read measured at L %0d", mode_name(required[r]), latency));
    end
  end
  foreach (counted[m]) begin
    bound = (m == MODE_DEFL_4K) ? -1 : 4 * idle_bound(m, latency);
    report_figure($sformatf("loaded %s L=%0d", mode_name(m), latency), worst[m],
                  real'(total[m]) / real'(counted[m]), counted[m], bound);
    if (bound >= 0 && worst[m] > bound) begin
      fail(
          $sformatf(
          "loaded %s read of %0d cycles at L %0d, bound %0d", mode_name(m), worst[m], latency, bound
          ));
    end
  end
endtask

// 16 random reads outstanding over stored LZ4 and raw pages while writes
// arrive at half the host bandwidth, at two values of L
// +LOAD_PAGES sets how many pages are stored and read (32), +LOAD_DEFLATE
// how many of them are written first with Deflate-1K kept (0), and
// +LOAD_WRITES=0 turns the write load off.
task automatic top_loaded_latency();
  content_e kinds[4] = '{KIND_QUARTER_SELF, KIND_REPEATED, KIND_RANDOM, KIND_WORDS};
  rga_mode_e required[] = '{MODE_LZ4_1K, MODE_LZ4_4K};
  int latencies[2] = '{40, 120};
  int unsigned reads;
  int unsigned pages;
  int unsigned deflate_pages;
  int unsigned writes;
  logic [31:0] saved[4];
  if (!$value$plusargs("LOADED_READS=%d", reads)) reads = 2000;
  if (!$value$plusargs("LOAD_PAGES=%d", pages)) pages = 32;
  if (!$value$plusargs("LOAD_DEFLATE=%d", deflate_pages)) deflate_pages = 0;
  if ($value$plusargs("LOAD_WRITES=%d", writes)) write_load_enabled = writes != 0;

  // Deflate pages first, then the mode registers as they were
  if (deflate_pages > 0) begin
    reg_read(REG_MODE_CTRL, saved[0]);
    reg_read(REG_PHI, saved[1]);
    reg_read(REG_MU_HUFF, saved[2]);
    reg_read(REG_MU_BLK, saved[3]);
    deflate_settings(1'b1);
    for (int page = 0; page < deflate_pages; page++) write_page(page, KIND_WORDS, 2100 + page);
    drain();
    reg_write(REG_MODE_CTRL, saved[0]);
    reg_write(REG_PHI, saved[1]);
    reg_write(REG_MU_HUFF, saved[2]);
    reg_write(REG_MU_BLK, saved[3]);
  end

  for (int page = deflate_pages; page < pages; page++) write_page(page, kinds[page%4], 300 + page);
  drain();
  for (int page = 0; page < pages; page++) void'(u_axi.read(line_addr(page, 0), random_id()));
  u_axi.wait_all();
  foreach (latencies[l]) loaded_reads(0, pages, latencies[l], reads, required);
  set_latency(LATENCY);
endtask

// Reads at full load while partial writes need fills
task automatic top_fill_starvation();
  rga_write_txn writes[$];
  longint worst;
  store_pages(0, 32, KIND_WORDS);
  fork
    link_traffic(8000, 100, 0, 32, 100, 16, 0);
  join_none
  for (int page = 0; page < 32; page++) begin
    writes.push_back(u_axi.write(
                     line_addr(
                         page, page % LINES_PER_PAGE
                     ),
                     random_id(),
                     content_line(
                         KIND_RANDOM, page, 0
                     ),
                     64'h0000_00ff_0000_0000
                     ));
    repeat (100) @(posedge clk);
  end
  wait fork;
  u_axi.wait_all();
  drain();
  worst = 0;
  foreach (writes[i])
    if (writes[i].b_cycle - writes[i].aw_cycle > worst)
      worst = writes[i].b_cycle - writes[i].aw_cycle;
  $display("fill: slowest partial write took %0d cycles from AW to B under full read load", worst);
  read_pages(0, 32);
endtask
