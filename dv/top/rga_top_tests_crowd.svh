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
localparam int unsigned CROWD_HALF = 8;
localparam int unsigned CROWD_SETTLE_CYCLES = 500;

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

// The read pages of one run, by mode, and the crowded subchannel. The
// far pages are the crowded ones, and other_pages is the list that the
// other half of a split load draws from.
class rga_crowd_set;
  longint unsigned far_pages[$];
  longint unsigned near_pages[$];
  longint unsigned raw_pages[$];
  longint unsigned other_pages[$];
  int unsigned crowded;
endclass

// LZ4-1K, raw and zero pages in 4:3:1 for a draw of 0 to 7
function automatic longint unsigned crowd_other_page(rga_crowd_set set, int unsigned draw);
  if (draw < 4) return set.near_pages[$urandom_range(set.near_pages.size()-1)];
  if (draw < 7) return set.raw_pages[$urandom_range(set.raw_pages.size()-1)];
  return CROWD_ZERO_PAGE;
endfunction

// Crowded pages in 8 of 16 draws, the others in 4:3:1
function automatic longint unsigned crowd_draw_page(rga_crowd_set set);
  int unsigned draw;
  draw = $urandom_range(15);
  if (draw < 8) return set.far_pages[$urandom_range(set.far_pages.size()-1)];
  return crowd_other_page(set, draw - 8);
endfunction

// With N LZ4-1K and R raw pages, every LZ4-1K page is listed 4R times,
// every raw page 3N times and the zero page NR times, so that a uniform
// draw from the list takes the three modes in 4:3:1
function automatic void crowd_other_list(rga_crowd_set set);
  set.other_pages.delete();
  foreach (set.near_pages[i]) begin
    repeat (4 * set.raw_pages.size()) set.other_pages.push_back(set.near_pages[i]);
  end
  foreach (set.raw_pages[i]) begin
    repeat (3 * set.near_pages.size()) set.other_pages.push_back(set.raw_pages[i]);
  end
  repeat (set.near_pages.size() * set.raw_pages.size()) set.other_pages.push_back(CROWD_ZERO_PAGE);
endfunction

function automatic bit crowd_page_crowded(rga_crowd_set set, longint unsigned page);
  foreach (set.far_pages[i]) if (set.far_pages[i] == page) return 1'b1;
  return 1'b0;
endfunction

// Reads of the crowded pages still open when a read's AR was sent, and
// their data stripes
function automatic void crowd_ahead(rga_crowd_set set, rga_read_txn measured[$], rga_read_txn txn,
                                    output int unsigned reads, output longint unsigned stripes);
  longint unsigned page;
  reads   = 0;
  stripes = 0;
  foreach (measured[i]) begin
    page = measured[i].addr >> PAGE_OFFSET_WIDTH;
    if (!crowd_page_crowded(set, page)) continue;
    if (measured[i].ar_cycle < txn.ar_cycle && measured[i].r_cycle > txn.ar_cycle) begin
      reads++;
      stripes += data_stripe_count(entry_of(page));
    end
  end
endfunction

// The crowded port passes at most 8 stripes in 9 cycles
function automatic string crowd_ahead_text(int unsigned reads, longint unsigned stripes);
  return $sformatf(
      "%0d crowded reads open at its AR with %0d data stripes (%0d port cycles)",
      reads,
      stripes,
      (9 * stripes + 7) / 8
  );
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
// each mode, and reads of the four modes required. Late reads and the
// worst LZ4-4K read are printed with the crowded work open at their AR.
function automatic void crowd_judge(string label, rga_crowd_set set, rga_read_txn measured[$],
                                    int unsigned latency);
  rga_mode_e required[4] = '{MODE_LZ4_4K, MODE_LZ4_1K, MODE_RAW, MODE_ZERO};
  rga_read_txn txn;
  rga_read_txn worst_read[rga_mode_e];
  int unsigned over;
  int unsigned ahead_reads;
  int unsigned most_reads;
  longint unsigned ahead_stripes;
  longint unsigned most_stripes;
  longint worst[rga_mode_e];
  longint total[rga_mode_e];
  longint counted[rga_mode_e];
  rga_mode_e mode;
  longint cycles;
  longint bound;
  string text;

  over = 0;
  most_reads = 0;
  most_stripes = 0;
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
      crowd_ahead(set, measured, txn, ahead_reads, ahead_stripes);
      if (ahead_reads > most_reads) most_reads = ahead_reads;
      if (ahead_stripes > most_stripes) most_stripes = ahead_stripes;
      text = $sformatf(
          "%s L=%0d: read of %0d cycles, bound %0d: %s, %s",
          label,
          latency,
          cycles,
          bound,
          crowd_read_text(
              txn, mode
          ),
          crowd_ahead_text(
              ahead_reads, ahead_stripes
          )
      );

      // Past the first failures the late reads are only listed
      if (over <= CROWD_FAIL_LINES) fail(text);
      else $display("late read: %s", text);
    end
  end
  if (over > CROWD_FAIL_LINES) begin
    fail($sformatf(
         "%s L=%0d: %0d reads over their bound in all, the first %0d failed above",
         label,
         latency,
         over,
         CROWD_FAIL_LINES
         ));
  end
  $display(
      "figure: %s L=%0d: %0d late reads, at most %0d crowded reads and %0d data stripes open at a late read's AR",
      label, latency, over, most_reads, most_stripes);
  foreach (counted[m]) begin
    report_figure($sformatf("%s %s L=%0d", label, mode_name(m), latency), worst[m],
                  real'(total[m]) / real'(counted[m]), counted[m], 4 * idle_bound(m, latency));
    text = crowd_read_text(worst_read[m], m);
    if (m == MODE_LZ4_4K) begin
      crowd_ahead(set, measured, worst_read[m], ahead_reads, ahead_stripes);
      text = {text, ", ", crowd_ahead_text(ahead_reads, ahead_stripes)};
    end
    $display("%s: worst %s read at L %0d: %s", label, mode_name(m), latency, text);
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
// with an ID that no open read holds and its page drawn at random, while
// the write load runs. Cycles are the host master's clock count, as are
// the AR and R stamps.
task automatic crowd_drawn_reads(string label, rga_crowd_set set, int unsigned latency,
                                 longint unsigned window);
  rga_read_txn measured[$];
  rga_read_txn open_reads[$];
  rga_read_txn txn;
  logic [15:0] busy_ids;
  axi_id_t id;
  longint unsigned start;
  longint unsigned stop;

  crowd_load_begin(latency);
  repeat (CROWD_SETTLE_CYCLES) @(posedge clk);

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
  crowd_write_rate(label, latency, start, stop);
  crowd_judge(label, set, measured, latency);
endtask

// 16 reads outstanding for `window` cycles at one value of L, 8 on the
// crowded pages and 8 drawn from other_pages, every open read with its own
// ID, while the write load runs. The load runs `settle` cycles first.
task automatic crowd_split_reads(string label, rga_crowd_set set, int unsigned latency,
                                 longint unsigned window, int unsigned settle);
  rga_read_txn measured[$];
  rga_read_txn crowded_open[$];
  rga_read_txn other_open[$];
  rga_read_txn txn;
  logic [15:0] busy_ids;
  axi_id_t id;
  longint unsigned start;
  longint unsigned stop;
  longint unsigned page;
  bit crowded_half;

  crowd_load_begin(latency);
  repeat (settle) @(posedge clk);

  // Measurement
  start = u_axi.cycle;
  while (u_axi.cycle < start + window) begin
    for (int i = crowded_open.size() - 1; i >= 0; i--) begin
      if (crowded_open[i].done) crowded_open.delete(i);
    end
    for (int i = other_open.size() - 1; i >= 0; i--) if (other_open[i].done) other_open.delete(i);
    for (int half = 0; half < 2; half++) begin
      crowded_half = (half == 0);
      if ((crowded_half ? crowded_open.size() : other_open.size()) >= CROWD_HALF) continue;
      busy_ids = '0;
      foreach (crowded_open[i]) busy_ids[4'(crowded_open[i].id)] = 1'b1;
      foreach (other_open[i]) busy_ids[4'(other_open[i].id)] = 1'b1;
      id = crowd_free_id(busy_ids);
      page = crowded_half ? set.far_pages[$urandom_range(set.far_pages.size()-1)] :
          set.other_pages[$urandom_range(set.other_pages.size()-1)];
      txn = u_axi.read(line_addr(page, $urandom_range(LINES_PER_PAGE - 1)), id);
      measured.push_back(txn);
      if (crowded_half) crowded_open.push_back(txn);
      else other_open.push_back(txn);
    end
    @(posedge clk);
  end
  crowd_load_end(measured, stop);
  crowd_write_rate(label, latency, start, stop);
  crowd_judge(label, set, measured, latency);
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

// The read set stored and checked, and one read of each page to cache
// its map line
task automatic crowd_prepare(rga_crowd_set set, output bit ready);
  map_entry_t entry;
  ready = 1'b0;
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
  crowd_other_list(set);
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
  ready = 1'b1;
endtask

// 16 reads outstanding over one or two large LZ4-4K pages of one
// subchannel and LZ4-1K, raw and zero pages of the others, with
// whole-line writes offered at half the host bandwidth, at L = 40 and
// L = 120 (+CROWD_CYCLES sets the measured cycles, 3000). Unless drawn,
// 8 reads stay on the crowded pages and 8 on the others. Drawn picks the
// page of every new read at random, a crowded one in 8 draws of 16, so
// the slow crowded reads pile up.
task automatic crowd_test(string label, bit drawn);
  int latencies[2] = '{40, 120};
  longint unsigned window;
  longint unsigned saved_age;
  rga_crowd_set set;
  bit ready;
  set = new();
  if (!$value$plusargs("CROWD_CYCLES=%d", window)) window = 3000;
  crowd_prepare(set, ready);
  if (!ready) return;

  // A read open for 20,000 cycles has long missed every bound here
  saved_age = u_axi.age_cycles;
  u_axi.age_cycles = 20000;
  mixed_mode_settings(32'h20, 32'h140);
  foreach (latencies[l]) begin
    if (drawn) crowd_drawn_reads(label, set, latencies[l], window);
    else crowd_split_reads(label, set, latencies[l], window, CROWD_SETTLE_CYCLES);
  end
  u_axi.age_cycles = saved_age;
  set_latency(LATENCY);
endtask

task automatic top_loaded_crowded();
  crowd_test("loaded crowded", 1'b0);
endtask

task automatic top_loaded_crowded_drawn();
  crowd_test("loaded crowded drawn", 1'b1);
endtask
