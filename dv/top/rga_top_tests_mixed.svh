// Loaded reads over pages of every stored mode, with fills and whole-page writes

localparam longint unsigned MIXED_READ_PAGES = 12;
localparam longint unsigned MIXED_RAW_PAGE = 8;
localparam longint unsigned MIXED_DEFLATE_1K_PAGE = 9;
localparam longint unsigned MIXED_DEFLATE_4K_PAGE = 10;
localparam longint unsigned MIXED_FILL_FIRST = 16;
localparam longint unsigned MIXED_FILL_PAGES = 24;
localparam longint unsigned MIXED_POOL_FIRST = 64;

typedef enum int {
  STYLE_NEAR,
  STYLE_FAR,
  STYLE_LETTERS
} mixed_style_e;

rga_mode_e mixed_modes[MIXED_READ_PAGES];
bit mixed_load_on = 1'b0;
longint unsigned mixed_pages_started = 0;
rga_write_txn mixed_writes[$];

// Page images. STYLE_NEAR pages hold text, records and short repeats, with
// a long random run in one step of every `sparse` on average, so they
// compress, but not far. STYLE_FAR repeats a random block of 100 to 2,000
// bytes right after itself, so that only the 4 KB window finds the long
// repeats. STYLE_LETTERS draws a, b, c and d with probabilities 1/2, 1/4,
// 1/8 and 1/16, and a random capital otherwise.
class rga_mixed_page;
  logic [7:0] image[PAGE_BYTES];
  int unsigned fill;
  logic [31:0] seed;
  logic [31:0] draws;
  int unsigned records;
  string words[16] = '{
      "page ",
      "line ",
      "frame ",
      "slab ",
      "chunk ",
      "stripe ",
      "table ",
      "entry ",
      "read ",
      "write ",
      "fill ",
      "evict ",
      "token ",
      "match ",
      "class ",
      "queue "
  };

  function int unsigned random(int unsigned range);
    logic [31:0] value;
    draws++;
    value = seed * 32'h9e37_79b1 ^ draws * 32'h85eb_ca6b;
    value = value ^ (value >> 15);
    value = value * 32'hc2b2_ae35;
    value = value ^ (value >> 13);
    return int'(value % range);
  endfunction

  function void put(logic [7:0] value);
    if (fill < PAGE_BYTES) image[fill] = value;
    fill++;
  endfunction

  function void copy(int unsigned distance, int unsigned length);
    for (int unsigned i = 0; i < length; i++) begin
      if (fill >= distance && fill < PAGE_BYTES) put(image[fill-distance]);
      else put(8'(random(256)));
    end
  endfunction

  function void random_bytes(int unsigned length);
    for (int unsigned i = 0; i < length; i++) put(8'(random(256)));
  endfunction

  function void text(int unsigned count);
    string word;
    for (int unsigned w = 0; w < count; w++) begin
      word = words[random(16)];
      for (int i = 0; i < word.len(); i++) put(word[i]);
      if (random(4) == 0) put(8'(8'h30 + random(10)));
    end
  endfunction

  // A 16-byte record whose counter changes in its low digits only
  function void record();
    int unsigned value;
    value = records++;
    put("r");
    put("e");
    put("c");
    put(" ");
    for (int d = 7; d >= 0; d--) put(8'(8'h30 + (value / (10 ** d)) % 10));
    put(" ");
    put("o");
    put("k");
    put(8'h0a);
  endfunction

  // Short repeats at distances up to 64 among random bytes
  function void short_repeats();
    int unsigned repeats;
    repeats = 2 + random(4);
    for (int unsigned r = 0; r < repeats; r++) begin
      random_bytes(6 + random(10));
      copy(4 + random(61), 4 + random(3));
    end
  endfunction

  function void digits();
    int unsigned fields;
    logic [7:0] separators[3] = '{",", ";", ":"};
    fields = 4 + random(12);
    for (int unsigned f = 0; f < fields; f++) begin
      for (int unsigned d = random(5); d < 6; d++) put(8'(8'h30 + random(10)));
      put(separators[random(3)]);
    end
  endfunction

  function void near_text(int unsigned sparse, int unsigned limit);
    int unsigned step;
    while (fill < limit) begin
      if (random(sparse) == 0) begin
        random_bytes(200 + random(901));
        copy(64, 4 + random(3));
      end else begin
        step = random(6);
        if (step == 4) record();
        else if (step == 5) short_repeats();
        else text(3 + random(8));
      end
    end
  endfunction

  function void far_text(int unsigned limit);
    int unsigned step;
    while (fill < limit) begin
      step = random(3);
      if (step == 0) text(3 + random(8));
      else if (step == 1) digits();
      else short_repeats();
    end
  endfunction

  function void build(mixed_style_e style, int unsigned page_seed, int unsigned variant);
    int unsigned block;
    int unsigned start;
    int unsigned draw;
    seed  = page_seed;
    draws = 0;
    fill  = 0;
    case (style)
      STYLE_NEAR: near_text(48 + 16 * (variant % 2), PAGE_BYTES);
      STYLE_FAR: begin
        block = 100 + random(1901);
        start = random(PAGE_BYTES - 2 * block);
        far_text(start);
        fill = start;
        random_bytes(block);
        copy(block, block);
        far_text(PAGE_BYTES);
      end
      default: begin
        for (int b = 0; b < PAGE_BYTES; b++) begin
          draw = random(16);
          if (draw < 8) put("a");
          else if (draw < 12) put("b");
          else if (draw < 14) put("c");
          else if (draw < 15) put("d");
          else put(8'(8'h41 + random(26)));
        end
      end
    endcase
  endfunction

  function line_data_t line(int unsigned index);
    line_data_t data;
    for (int b = 0; b < LINE_BYTES; b++) data[8*b+:8] = image[LINE_BYTES*index+b];
    return data;
  endfunction
endclass

rga_mixed_page mixed_image = new();

function automatic void mixed_write_page(longint unsigned page, mixed_style_e style,
                                         int unsigned seed);
  mixed_image.build(style, seed, int'(page));
  for (int line = 0; line < LINES_PER_PAGE; line++) begin
    void'(u_axi.write(line_addr(page, line), random_id(), mixed_image.line(line), '1));
  end
endfunction

task automatic mixed_mode_settings(logic [31:0] mode_ctrl, logic [31:0] mu_blk);
  reg_write(REG_MODE_CTRL, mode_ctrl);
  reg_write(REG_PHI, 32'hff);
  reg_write(REG_MU_HUFF, 32'hffff);
  reg_write(REG_MU_BLK, mu_blk);
endtask

// Host write load at half the host bandwidth: one line every other cycle on
// average, half of them whole-line or partial writes to random lines of the
// stored fill pages, which need fills, and half the lines of whole pages of
// a pool
task automatic mixed_write_load(longint unsigned pool_pages);
  longint unsigned page;
  int unsigned line;
  line_mask_t strobe;
  page = 0;
  line = 0;
  while (mixed_load_on) begin
    if ($urandom_range(1) == 0 && u_axi.requests.aw_queue.size() < WRITE_BACKLOG) begin
      if ($urandom_range(1) == 0) begin
        strobe = ($urandom_range(3) == 0) ? {$urandom(), $urandom()} : '1;
        mixed_writes.push_back(u_axi.write(
                               line_addr(
                                   MIXED_FILL_FIRST + $urandom_range(
                                       MIXED_FILL_PAGES - 1
                                   ),
                                   $urandom_range(
                                       LINES_PER_PAGE - 1)
                               ),
                               random_id(),
                               content_line(
                                   KIND_RANDOM, $urandom(), 0
                               ),
                               strobe
                               ));
      end else begin
        mixed_writes.push_back(u_axi.write(
                               line_addr(
                                   MIXED_POOL_FIRST + page, line
                               ),
                               random_id(),
                               content_line(
                                   content_e'(1 + page % (CONTENT_KINDS - 1)),
                                   900 + int'(mixed_pages_started),
                                   line
                               ),
                               '1
                               ));
        if (line == 0) mixed_pages_started++;
        line++;
        if (line == LINES_PER_PAGE) begin
          line = 0;
          page = (page + 1) % pool_pages;
        end
      end
    end
    @(posedge clk);
  end
endtask

// 16 reads outstanding over the read pages at one value of L, each with an
// ID that no open read holds, while the write load runs. The load first
// runs until the free frames are down to their low-water mark, so that
// evictions and fills run for the whole measurement.
task automatic mixed_loaded_reads(int unsigned latency, int unsigned reads);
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
  mixed_writes.delete();
  warm_pages = mixed_pages_started + CFG.frames / 2 + 8;
  mixed_load_on = 1'b1;
  fork
    mixed_write_load(4 * CFG.frames);
  join_none

  // Warm-up
  start = cycle;
  do begin
    repeat (64) @(posedge clk);
    reg_read(REG_FREE_FRAMES, free_frames);
  end while ((mixed_pages_started < warm_pages || free_frames > low) &&
             cycle - start < 800 * (CFG.frames + 8));
  $display("loaded mixed: L %0d, warm-up %0d cycles, %0d free frames (low-water mark %0d)",
           latency, cycle - start, free_frames, low);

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
          line_addr($urandom_range(MIXED_READ_PAGES - 1), $urandom_range(LINES_PER_PAGE - 1)), id);
      measured.push_back(txn);
      open_reads.push_back(txn);
      issued++;
    end
    @(posedge clk);
  end
  foreach (measured[i]) u_axi.wait_read(measured[i]);
  stop = cycle;
  mixed_load_on = 1'b0;
  wait fork;
  u_axi.wait_all();

  accepted = 0;
  foreach (mixed_writes[i]) begin
    if (mixed_writes[i].aw_cycle >= longint'(start) && mixed_writes[i].aw_cycle <= longint'(stop))
      accepted++;
  end
  $display(
      "figure: loaded mixed L=%0d: %0d writes accepted in %0d cycles (%0.3f a cycle, offered 0.5)",
      latency, accepted, stop - start, real'(accepted) / real'(stop - start));

  foreach (measured[i]) begin
    txn = measured[i];
    mode = mixed_modes[txn.addr>>PAGE_OFFSET_WIDTH];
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
  foreach (counted[m]) begin
    bound = (m == MODE_DEFL_4K) ? -1 : 4 * idle_bound(m, latency);
    report_figure($sformatf("loaded mixed %s L=%0d", mode_name(m), latency), worst[m],
                  real'(total[m]) / real'(counted[m]), counted[m], bound);
    if (bound >= 0 && worst[m] > bound) begin
      fail($sformatf(
           "loaded mixed %s read of %0d cycles at L %0d, bound %0d",
           mode_name(
               m
           ),
           worst[m],
           latency,
           bound
           ));
    end
  end
  for (int m = 0; m <= MODE_DEFL_1K; m++) begin
    if (!counted.exists(rga_mode_e'(m))) begin
      fail($sformatf("no %s read measured at L %0d", mode_name(rga_mode_e'(m)), latency));
    end
  end
endtask

// Pages of every mode read together under a write load with fills, at two
// values of L. Pages 0 to 3 are LZ4-1K candidates, 4 to 7 LZ4-4K ones, 8 is
// random, 9 and 10 are Deflate-1K and Deflate-4K candidates and 11 is never
// written. Fill pages 16 to 39 are stored in the same four phases, eight
// LZ4-1K and eight LZ4-4K candidates and four of each Deflate mode.
task automatic top_loaded_mixed();
  int latencies[2] = '{40, 120};
  int unsigned reads;
  int unsigned sharing[N_SUB];
  map_entry_t entry;
  if (!$value$plusargs("LOADED_READS=%d", reads)) reads = 1000;

  for (int phase = 0; phase < 4; phase++) begin
    mixed_mode_settings((phase < 2) ? 32'h20 : 32'h21, (phase % 2 == 0) ? 32'hffff : 32'h0);
    for (longint unsigned page = 0; page < MIXED_READ_PAGES; page++) begin
      if (page < 4 && phase == 0) mixed_write_page(page, STYLE_NEAR, 7100 + int'(page));
      if (page >= 4 && page < 8 && phase == 1) mixed_write_page(page, STYLE_FAR, 7100 + int'(page));
      if (page == MIXED_RAW_PAGE && phase == 1) write_page(page, KIND_RANDOM, 7108);
      if (page == MIXED_DEFLATE_1K_PAGE && phase == 2) begin
        mixed_write_page(page, STYLE_LETTERS, 7109);
      end
      if (page == MIXED_DEFLATE_4K_PAGE && phase == 3) begin
        mixed_write_page(page, STYLE_LETTERS, 7110);
      end
    end
    for (longint unsigned page = 0; page < MIXED_FILL_PAGES; page++) begin
      if ((page < 16) ? (page / 8 == longint'(phase)) : (2 + (page - 16) / 4 == longint'(phase)))
      begin
        mixed_write_page(MIXED_FILL_FIRST + page,
                         (phase < 2) ? mixed_style_e'(phase) : STYLE_LETTERS, 7200 + int'(page));
      end
    end
    drain();
  end

  // One read of each page caches its map line
  for (longint unsigned page = 0; page < MIXED_READ_PAGES; page++) begin
    void'(u_axi.read(line_addr(page, 0), random_id()));
  end
  u_axi.wait_all();

  foreach (sharing[s]) sharing[s] = 0;
  for (int page = 0; page < MIXED_READ_PAGES; page++) begin
    entry = entry_of(page);
    mixed_modes[page] = entry.mode;
    if (entry.mode != MODE_ZERO) sharing[entry.sub]++;
    $display("loaded mixed: page %0d stored as %s, class %0d, subchannel %0d", page, mode_name(
             entry.mode), entry.slab_class, entry.sub);
  end
  foreach (sharing[s]) $display("loaded mixed: subchannel %0d holds %0d read pages", s, sharing[s]);
  if (mixed_modes[MIXED_DEFLATE_1K_PAGE] != MODE_DEFL_1K) fail("page 9 not stored as Deflate-1K");
  if (mixed_modes[MIXED_DEFLATE_4K_PAGE] != MODE_DEFL_4K) fail("page 10 not stored as Deflate-4K");
  if (mixed_modes[MIXED_RAW_PAGE] != MODE_RAW) fail("page 8 not stored raw");
  if (mixed_modes[MIXED_READ_PAGES-1] != MODE_ZERO) fail("page 11 not zero");

  // The load's evictions use the reset mode settings
  mixed_mode_settings(32'h20, 32'h140);
  foreach (latencies[l]) mixed_loaded_reads(latencies[l], reads);
  set_latency(LATENCY);
endtask
