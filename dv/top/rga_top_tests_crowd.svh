// Loaded reads that crowd one subchannel with large LZ4-4K jobs

localparam longint unsigned CROWD_FAR_FIRST = 0;
localparam longint unsigned CROWD_NEAR_FIRST = 32;
localparam longint unsigned CROWD_RAW_FIRST = 64;
localparam longint unsigned CROWD_ZERO_PAGE = 90;
localparam longint unsigned CROWD_WRITE_FIRST = 100;
localparam longint unsigned CROWD_WRITE_PAGES = 24;
localparam longint unsigned CROWD_MIN_STRIPES = 34;
localparam int unsigned CROWD_NEAR_PAGES = 4;
localparam int unsigned CROWD_RAW_PAGES = 2;
localparam int unsigned CROWD_FAIL_LINES = 32;

bit crowd_load_on = 1'b0;
rga_write_txn crowd_writes[$];

// Text, a random block, more random bytes and then the block again about
// 2 KB on, so that only the 4 KB window finds the repeat
// and the stored chunk keeps 34 or more data stripes
function automatic void crowd_far_image(int unsigned seed);
  int unsigned block;
  int unsigned start;
  int unsigned copy_at;
  mixed_image.seed = seed;
  mixed_image.draws = 0;
  mixed_image.fill = 0;
  mixed_image.records = 0;
  block = 900 + mixed_image.random(200);
  start = 320 + mixed_image.random(64);
  copy_at = start + block + 1000;
  mixed_image.far_text(start);
  mixed_image.fill = start;
  mixed_image.random_bytes(block);
  mixed_image.random_bytes(copy_at - mixed_image.fill);
  mixed_image.copy(copy_at - start, block);
  mixed_image.random_bytes(300);
  mixed_image.far_text(PAGE_BYTES);
endfunction

task automatic crowd_write_far_page(longint unsigned page, int unsigned seed);
  crowd_far_image(seed);
  for (int line = 0; line < LINES_PER_PAGE; line++) begin
    void'(u_axi.write(line_addr(page, line), random_id(), mixed_image.line(line), '1));
  end
endtask

// Whole-line writes to random lines of the write pages, offered with
// probability one half in every cycle
task automatic crowd_write_load();
  while (crowd_load_on) begin
    if ($urandom_range(1) == 0 && u_axi.requests.aw_queue.size() < WRITE_BACKLOG) begin
      crowd_writes.push_back(u_axi.write(
                             line_addr(
                                 CROWD_WRITE_FIRST + $urandom_range(
                                     CROWD_WRITE_PAGES - 1
                                 ),
                                 $urandom_range(
                                     LINES_PER_PAGE - 1)
                             ),
                             random_id(),
                             content_line(
                                 KIND_RANDOM, $urandom(), 0
                             ),
                             '1
                             ));
    end
    @(posedge clk);
  end
endtask

// The read pages of one run, by mode, and the crowded subchannel
class rga_crowd_set;
  longint unsigned far_pages[$];
  longint unsigned near_pages[$];
  longint unsigned raw_pages[$];
  int unsigned crowded;
endclass

function automatic longint unsigned crowd_draw_page(rga_crowd_set set);
  int unsigned draw;
  draw = $urandom_range(15);
  if (draw < 8) return set.far_pages[$urandom_range(set.far_pages.size()-1)];
  if (draw < 12) return set.near_pages[$urandom_range(set.near_pages.size()-1)];
  if (draw < 15) return set.raw_pages[$urandom_range(set.raw_pages.size()-1)];
  return CROWD_ZERO_PAGE;
endfunction

function automatic string crowd_read_text(rga_read_txn txn, rga_mode_e mode);
  map_entry_t entry;
  entry = entry_of(txn.addr >> PAGE_OFFSET_WIDTH);
  return $sformatf(
      "ID %0h page %0d line %0d (%s, subchannel %0d), AR cycle %0d, R cycle %0d",
      txn.id,
      txn.addr >> PAGE_OFFSET_WIDTH,
      (txn.addr % PAGE_BYTES) / LINE_BYTES,
      mode_name(
          mode
      ),
      entry.sub,
      txn.ar_cycle,
      txn.r_cycle
  );
endfunction

// Writes accepted between start and stop, as a rate
function automatic void crowd_write_rate(string label, int unsigned latency, longint unsigned start,
                                         longint unsigned stop);
  longint unsigned accepted;
  accepted = 0;
  foreach (crowd_writes[i]) begin
    if (crowd_writes[i].aw_cycle >= longint'(start) && crowd_writes[i].aw_cycle <= longint'(stop))
      accepted++;
  end
  $display("figure: %s L=%0d: %0d writes accepted in %0d cycles (%0.3f a cycle, offered 0.5)",
           label, latency, accepted, stop - start, real'(accepted) / real'(stop - start));
  if (accepted == 0) fail($sformatf("%s: no write accepted at L %0d", label, latency));
endfunction

// Every read against four times its mode's idle bound, the worst read of
// each mode, and reads of the four modes required
function automatic void crowd_judge(string label, rga_read_txn measured[$], int unsigned latency);
  rga_mode_e required[4] = '{MODE_LZ4_4K, MODE_LZ4_1K, MODE_RAW, MODE_ZERO};
  rga_read_txn txn;
  rga_read_txn worst_read[rga_mode_e];
  int unsigned over;
  longint worst[rga_mode_e];
  longint total[rga_mode_e];
  longint counted[rga_mode_e];
  rga_mode_e mode;
  longint cycles;
  longint bound;

  over = 0;
  foreach (measured[i]) begin
    txn = measured[i];
    mode = entry_of(txn.addr >> PAGE_OFFSET_WIDTH).mode;
    cycles = txn.r_cycle - txn.ar_cycle;
    bound = 4 * idle_bound(mode, latency);
    if (!counted.exists(mode)) begin
      counted[mode] = 0;
      total[mode]   = 0;
      worst[mode]   = -1;
    end
    counted[mode]++;
    total[mode] += cycles;
    if (cycles > worst[mode]) begin
      worst[mode] = cycles;
      worst_read[mode] = txn;
    end
    if (cycles > bound) begin
      over++;
      if (over <= CROWD_FAIL_LINES) begin
        fail($sformatf(
             "%s L=%0d: read of %0d cycles, bound %0d: %s",
             label,
             latency,
             cycles,
             bound,
             crowd_read_text(
                 txn, mode
             )
             ));
      end
    end
  end
  if (over > CROWD_FAIL_LINES) begin
    fail($sformatf(
         "%s L=%0d: %0d reads over their bound in all, %0d shown",
         label,
         latency,
         over,
         CROWD_FAIL_LINES
         ));
  end
  foreach (counted[m]) begin
    report_figure($sformatf("%s %s L=%0d", label, mode_name(m), latency), worst[m],
                  real'(total[m]) / real'(counted[m]), counted[m], 4 * idle_bound(m, latency));
    $display("%s: worst %s read at L %0d: %s", label, mode_name(m), latency, crowd_read_text(
             worst_read[m], m));
  end
  foreach (required[r]) begin
    if (!counted.exists(required[r])) begin
      fail($sformatf("%s: no %s read measured at L %0d", label, mode_name(required[r]), latency));
    end
  end
endfunction

// A random ID among those that no open read holds
function automatic axi_id_t crowd_free_id(logic [15:0] busy_ids);
  int unsigned first;
  axi_id_t id;
  first = $urandom_range(15);
  id = axi_id_t'(first);
  for (int k = 15; k >= 0; k--) begin
    if (!busy_ids[4'((first+k)%16)]) id = axi_id_t'((first + k) % 16);
  end
  return id;
endfunction

// Write load on at one value of L. The load runs as a child of the
// calling process, so crowd_load_end must be called from the same one.
task automatic crowd_load_begin(int unsigned latency);
  set_latency(latency);
  crowd_writes.delete();
  crowd_load_on = 1'b1;
  fork
    crowd_write_load();
  join_none
endtask

// Every measured read done, the cycle then, and the write load drained
task automatic crowd_load_end(rga_read_txn measured[$], output longint unsigned stop);
  foreach (measured[i]) u_axi.wait_read(measured[i]);
  stop = u_axi.cycle;
  crowd_load_on = 1'b0;
  wait fork;
  u_axi.wait_all();
endtask

// 16 reads kept outstanding for `window` cycles at one value of L, each
// with an ID that no open read holds, while the write load runs. Cycles
// are the host master's clock count, as are the AR and R stamps.
task automatic crowd_loaded_reads(rga_crowd_set set, int unsigned latency, longint unsigned window);
  rga_read_txn measured[$];
  rga_read_txn open_reads[$];
  rga_read_txn txn;
  logic [15:0] busy_ids;
  axi_id_t id;
  longint unsigned start;
  longint unsigned stop;

  crowd_load_begin(latency);
  repeat (500) @(posedge clk);

  // Measurement
  start = u_axi.cycle;
  while (u_axi.cycle < start + window) begin
    for (int i = open_reads.size() - 1; i >= 0; i--) begin
      if (open_reads[i].done) open_reads.delete(i);
    end
    if (u_axi.reads_outstanding + u_axi.requests.ar_queue.size() < 16) begin
      busy_ids = '0;
      foreach (open_reads[i]) busy_ids[4'(open_reads[i].id)] = 1'b1;
      id  = crowd_free_id(busy_ids);
      txn = u_axi.read(line_addr(crowd_draw_page(set), $urandom_range(LINES_PER_PAGE - 1)), id);
      measured.push_back(txn);
      open_reads.push_back(txn);
    end
    @(posedge clk);
  end
  crowd_load_end(measured, stop);
  crowd_write_rate("loaded crowded", latency, start, stop);
  crowd_judge("loaded crowded", measured, latency);
endtask

// Candidates of each mode are stored, and the read set is taken from
// their map entries: the subchannel that holds the most LZ4-4K pages of
// CROWD_MIN_STRIPES data stripes or more gets two of them read, and
// LZ4-1K and raw pages are read only from the other subchannels. The
// allocator's choice of subchannel is free, so the test reads it back
// instead of predicting it. 2 N_SUB far candidates put two on one
// subchannel whatever the choice.
task automatic crowd_store(rga_crowd_set set);
  map_entry_t entry;
  int unsigned far_count[N_SUB];
  int unsigned near_taken[N_SUB];
  bit near_used[2*N_SUB];
  int unsigned best;
  longint unsigned stripes;

  mixed_mode_settings(32'h20, 32'h0);
  for (longint unsigned k = 0; k < 2 * N_SUB; k++) begin
    crowd_write_far_page(CROWD_FAR_FIRST + k, 8100 + int'(k));
  end
  drain();
  mixed_mode_settings(32'h20, 32'hffff);
  for (longint unsigned k = 0; k < 2 * N_SUB; k++) begin
    mixed_write_page(CROWD_NEAR_FIRST + k, STYLE_NEAR, 8200 + int'(k));
  end
  for (longint unsigned k = 0; k < N_SUB; k++) begin
    write_page(CROWD_RAW_FIRST + k, KIND_RANDOM, 8300 + int'(k));
  end
  drain();

  // The crowded subchannel
  foreach (far_count[s]) far_count[s] = 0;
  for (longint unsigned k = 0; k < 2 * N_SUB; k++) begin
    entry   = entry_of(CROWD_FAR_FIRST + k);
    stripes = data_stripe_count(entry);
    $display("loaded crowded: page %0d stored as %s, class %0d, %0d data stripes, subchannel %0d",
             CROWD_FAR_FIRST + k, mode_name(entry.mode), entry.slab_class, stripes, entry.sub);
    if (entry.mode == MODE_LZ4_4K && stripes >= CROWD_MIN_STRIPES) far_count[entry.sub]++;
  end
  best = 0;
  foreach (far_count[s]) if (far_count[s] > far_count[best]) best = s;
  set.crowded = best;
  for (longint unsigned k = 0; k < 2 * N_SUB; k++) begin
    entry   = entry_of(CROWD_FAR_FIRST + k);
    stripes = data_stripe_count(entry);
    if (entry.mode == MODE_LZ4_4K && entry.sub == best && stripes >= CROWD_MIN_STRIPES &&
        set.far_pages.size() < 2) begin
      set.far_pages.push_back(CROWD_FAR_FIRST + k);
    end
  end

  // LZ4-1K and raw pages of the other subchannels, one to a subchannel
  // where there are enough
  foreach (near_taken[s]) near_taken[s] = 0;
  foreach (near_used[k]) near_used[k] = 1'b0;
  for (longint unsigned k = 0; k < 2 * N_SUB; k++) begin
    entry = entry_of(CROWD_NEAR_FIRST + k);
    $display("loaded crowded: page %0d stored as %s, class %0d, subchannel %0d",
             CROWD_NEAR_FIRST + k, mode_name(entry.mode), entry.slab_class, entry.sub);
  end
  for (int round = 0; round < 2; round++) begin
    for (longint unsigned k = 0; k < 2 * N_SUB; k++) begin
      entry = entry_of(CROWD_NEAR_FIRST + k);
      if (entry.mode == MODE_LZ4_1K && entry.sub != best && near_taken[entry.sub] == round &&
          !near_used[k] && set.near_pages.size() < CROWD_NEAR_PAGES) begin
        set.near_pages.push_back(CROWD_NEAR_FIRST + k);
        near_taken[entry.sub]++;
        near_used[k] = 1'b1;
      end
    end
  end
  for (longint unsigned k = 0; k < N_SUB; k++) begin
    entry = entry_of(CROWD_RAW_FIRST + k);
    $display("loaded crowded: page %0d stored as %s, class %0d, subchannel %0d",
             CROWD_RAW_FIRST + k, mode_name(entry.mode), entry.slab_class, entry.sub);
    if (entry.mode == MODE_RAW && entry.sub != best && set.raw_pages.size() < CROWD_RAW_PAGES) begin
      set.raw_pages.push_back(CROWD_RAW_FIRST + k);
    end
  end
  if (entry_of(CROWD_ZERO_PAGE).mode != MODE_ZERO) fail("the zero page has a stored entry");
endtask

// 16 reads outstanding over one or two large LZ4-4K pages of one
// subchannel and LZ4-1K, raw and zero pages of the others, with
// whole-line writes offered at half the host bandwidth, at L = 40 and
// L = 120 (+CROWD_CYCLES sets the measured cycles, 3000)
task automatic top_loaded_crowded();
  int latencies[2] = '{40, 120};
  longint unsigned window;
  longint unsigned saved_age;
  map_entry_t entry;
  rga_crowd_set set;
  set = new();
  if (!$value$plusargs("CROWD_CYCLES=%d", window)) window = 3000;
  crowd_store(set);
  if (set.far_pages.size() == 0 || set.near_pages.size() == 0 || set.raw_pages.size() == 0) begin
    fail($sformatf(
         "loaded crowded: read set incomplete, %0d LZ4-4K pages of %0d or more data stripes on subchannel %0d, %0d LZ4-1K and %0d raw pages on the others",
         set.far_pages.size(),
         CROWD_MIN_STRIPES,
         set.crowded,
         set.near_pages.size(),
         set.raw_pages.size()
         ));
    return;
  end
  foreach (set.far_pages[i]) begin
    $display("loaded crowded: reads LZ4-4K page %0d on subchannel %0d", set.far_pages[i],
             set.crowded);
  end
  foreach (set.near_pages[i]) begin
    entry = entry_of(set.near_pages[i]);
    $display("loaded crowded: reads LZ4-1K page %0d on subchannel %0d", set.near_pages[i],
             entry.sub);
  end
  foreach (set.raw_pages[i]) begin
    entry = entry_of(set.raw_pages[i]);
    $display("loaded crowded: reads raw page %0d on subchannel %0d", set.raw_pages[i], entry.sub);
  end

  // One read of each page caches its map line
  foreach (set.far_pages[i]) void'(u_axi.read(line_addr(set.far_pages[i], 0), random_id()));
  foreach (set.near_pages[i]) void'(u_axi.read(line_addr(set.near_pages[i], 0), random_id()));
  foreach (set.raw_pages[i]) void'(u_axi.read(line_addr(set.raw_pages[i], 0), random_id()));
  void'(u_axi.read(line_addr(CROWD_ZERO_PAGE, 0), random_id()));
  u_axi.wait_all();

  // A read open for 20,000 cycles has long missed every bound here
  saved_age = u_axi.age_cycles;
  u_axi.age_cycles = 20000;
  mixed_mode_settings(32'h20, 32'h140);
  foreach (latencies[l]) crowd_loaded_reads(set, latencies[l], window);
  u_axi.age_cycles = saved_age;
  set_latency(LATENCY);
endtask
