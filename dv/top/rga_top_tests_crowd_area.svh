// Loaded reads on two large LZ4-4K pages of the one subchannel with a slab area at init

localparam longint unsigned ONE_SUB_FIRST_PAGE = 40;
localparam longint unsigned ONE_SUB_FIRST_COUNT = 16;
localparam longint unsigned ONE_SUB_LARGE_PAGES[2] = '{43, 51};
localparam longint unsigned ONE_SUB_NEAR_PAGES[4] = '{2, 3, 4, 9};
localparam longint unsigned ONE_SUB_RAW_PAGES[2] = '{6, 8};
localparam longint unsigned ONE_SUB_ZERO_PAGE = 20;
localparam longint unsigned ONE_SUB_OTHER_PAGES[7] = '{2, 3, 4, 6, 8, 9, 20};
localparam longint unsigned ONE_SUB_MIN_STRIPES = 44;

typedef enum int {
  AREA_WORDS,
  AREA_RECORDS,
  AREA_REPEATS,
  AREA_GEOMETRIC
} area_image_e;

// Byte 7v with v geometric: each step up is taken with probability 2/3.
// LZ4 finds few matches of four bytes or more in such a page, so it stays
// near 48 data stripes as LZ4-4K without going raw.
function automatic void area_image(area_image_e kind, int unsigned seed);
  int unsigned value;
  int unsigned length;
  mixed_image.seed = seed;
  mixed_image.draws = 0;
  mixed_image.fill = 0;
  mixed_image.records = 0;
  while (mixed_image.fill < PAGE_BYTES) begin
    case (kind)
      AREA_WORDS:   mixed_image.text(8);
      AREA_RECORDS: mixed_image.record();
      AREA_REPEATS: begin
        length = 4 + mixed_image.random(29);
        mixed_image.random_bytes(length);
        mixed_image.copy(length, length * (1 + mixed_image.random(4)));
      end
      default: begin
        value = 0;
        while (mixed_image.random(3) < 2) value++;
        mixed_image.put(8'(7 * value));
      end
    endcase
  end
endfunction

task automatic area_write_page(longint unsigned page, area_image_e kind, int unsigned seed);
  area_image(kind, seed);
  for (int line = 0; line < LINES_PER_PAGE; line++) begin
    void'(u_axi.write(line_addr(page, line), random_id(), mixed_image.line(line), '1));
  end
endtask

// The page's map entry, with its layout printed
function automatic map_entry_t area_show_page(longint unsigned page);
  map_entry_t entry;
  entry = entry_of(page);
  $display(
      "loaded one subchannel: page %0d stored as %s, class %0d, %0d data stripes, subchannel %0d",
      page, mode_name(entry.mode), entry.slab_class,
      (entry.mode == MODE_ZERO) ? 0 : data_stripe_count(entry), entry.sub);
  return entry;
endfunction

function automatic void area_check_mode(longint unsigned page, rga_mode_e wanted);
  map_entry_t entry;
  entry = area_show_page(page);
  if (entry.mode != wanted) begin
    fail($sformatf(
         "loaded one subchannel: page %0d stored as %s, the test needs %s",
         page,
         mode_name(
             entry.mode
         ),
         mode_name(
             wanted
         )
         ));
  end
endfunction

task automatic area_check_free(int unsigned sub, logic [31:0] wanted, string when);
  logic [31:0] free;
  reg_read(REG_FREE_STRIPES + 12'(4 * sub), free);
  if (free != wanted) begin
    fail($sformatf(
         "loaded one subchannel: FREE_STRIPES[%0d] reads %0d %s, expected %0d",
         sub,
         free,
         when,
         wanted
         ));
  end
endtask

// Pages of several kinds at MU_BLK 0 while subchannel 0 alone has a slab
// area, among them the two large LZ4-4K pages. Then the other areas are
// opened and the LZ4-1K and raw pages are stored at MU_BLK 0xFFFF, where
// the allocator may place them on any subchannel.
task automatic area_store();
  map_entry_t entry;
  longint unsigned stripes;

  for (int s = 0; s < N_SUB; s++)
    area_check_free(s, (s == 0) ? WIDE_SLAB_STRIPES : 0, "after init");
  mixed_mode_settings(32'h20, 32'h0);
  for (
      longint unsigned page = ONE_SUB_FIRST_PAGE;
      page < ONE_SUB_FIRST_PAGE + ONE_SUB_FIRST_COUNT;
      page++
  ) begin
    if (page == ONE_SUB_LARGE_PAGES[0] || page == ONE_SUB_LARGE_PAGES[1]) begin
      area_write_page(page, AREA_GEOMETRIC, 8500 + int'(page));
    end else begin
      write_page(page, content_e'(1 + page % (CONTENT_KINDS - 1)), 8500 + int'(page));
    end
  end
  drain();

  // Layout of the large pages
  foreach (ONE_SUB_LARGE_PAGES[i]) begin
    entry   = area_show_page(ONE_SUB_LARGE_PAGES[i]);
    stripes = (entry.mode == MODE_ZERO) ? 0 : data_stripe_count(entry);
    if (entry.mode != MODE_LZ4_4K || entry.sub != 0 || stripes < ONE_SUB_MIN_STRIPES) begin
      fail($sformatf(
           "loaded one subchannel: page %0d must be LZ4-4K with %0d or more data stripes on subchannel 0, and is %s with %0d on subchannel %0d",
           ONE_SUB_LARGE_PAGES[i],
           ONE_SUB_MIN_STRIPES,
           mode_name(
               entry.mode
           ),
           stripes,
           entry.sub
           ));
    end
  end

  // The other slab areas, then the small pages
  for (int s = 1; s < N_SUB; s++) begin
    reg_write(REG_SLAB_LIMIT + 12'(4 * s), 32'(slab_base + WIDE_SLAB_STRIPES));
  end
  repeat (4) @(posedge clk);
  for (int s = 1; s < N_SUB; s++) area_check_free(s, WIDE_SLAB_STRIPES, "after the raise");
  mixed_mode_settings(32'h20, 32'hffff);
  area_write_page(ONE_SUB_NEAR_PAGES[0], AREA_WORDS, 8602);
  area_write_page(ONE_SUB_NEAR_PAGES[1], AREA_RECORDS, 8603);
  area_write_page(ONE_SUB_NEAR_PAGES[2], AREA_REPEATS, 8604);
  area_write_page(ONE_SUB_NEAR_PAGES[3], AREA_WORDS, 8609);
  foreach (ONE_SUB_RAW_PAGES[i]) write_page(ONE_SUB_RAW_PAGES[i], KIND_RANDOM, 8700 + int'(i));
  drain();
  foreach (ONE_SUB_NEAR_PAGES[i]) area_check_mode(ONE_SUB_NEAR_PAGES[i], MODE_LZ4_1K);
  foreach (ONE_SUB_RAW_PAGES[i]) area_check_mode(ONE_SUB_RAW_PAGES[i], MODE_RAW);
  area_check_mode(ONE_SUB_ZERO_PAGE, MODE_ZERO);
endtask

// Two large LZ4-4K pages on subchannel 0 and six small pages and a zero
// page, read 8 and 8 at a time while whole-line writes to pages 100 to
// 123 are offered at half the host bandwidth, at L = 40 and L = 120
// (+AREA_CYCLES sets the measured cycles, 4000). The DRAM model answers
// in exactly L, without bank-conflict penalties. It runs at any +PAGES of
// 124 or more, and the runs quoted use +PAGES=256 to keep init short.
task automatic top_loaded_one_subchannel();
  int latencies[2] = '{40, 120};
  longint unsigned window;
  longint unsigned saved_age;
  rga_crowd_set set;
  if (!$value$plusargs("AREA_CYCLES=%d", window)) window = 4000;
  if (host_pages < CROWD_WRITE_FIRST + CROWD_WRITE_PAGES) begin
    fail($sformatf(
         "loaded one subchannel: needs %0d pages, configured %0d",
         CROWD_WRITE_FIRST + CROWD_WRITE_PAGES,
         host_pages
         ));
    return;
  end
  area_store();
  if (errors != 0) return;
  set = new();
  set.crowded = 0;
  foreach (ONE_SUB_LARGE_PAGES[i]) set.far_pages.push_back(ONE_SUB_LARGE_PAGES[i]);
  foreach (ONE_SUB_OTHER_PAGES[i]) set.other_pages.push_back(ONE_SUB_OTHER_PAGES[i]);

  // One read of each page caches its map line
  foreach (ONE_SUB_LARGE_PAGES[i])
    void'(u_axi.read(line_addr(ONE_SUB_LARGE_PAGES[i], 0), random_id()));
  foreach (ONE_SUB_OTHER_PAGES[i])
    void'(u_axi.read(line_addr(ONE_SUB_OTHER_PAGES[i], 0), random_id()));
  u_axi.wait_all();

  // A read open for 20,000 cycles has long missed every bound here
  saved_age = u_axi.age_cycles;
  u_axi.age_cycles = 20000;
  ddr_post_all(DDR_CONFLICT, 0);
  foreach (latencies[l]) crowd_split_reads("loaded one subchannel", set, latencies[l], window, 0);
  ddr_post_all(DDR_CONFLICT, CONFLICT_CYCLES);
  u_axi.age_cycles = saved_age;
  set_latency(LATENCY);
endtask
