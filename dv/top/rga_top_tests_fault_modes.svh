// Single-device faults on pages of every stored mode

localparam logic [11:0] REG_ERR_RETRY = 12'h414;
localparam logic [11:0] REG_LOG_INFO = 12'h480;
localparam logic [11:0] REG_LOG_CLEAR = 12'h4A0;
localparam int unsigned LOG_ENTRIES = 4;
localparam int unsigned LOG_KIND_CRC = 1;
localparam int unsigned LOG_KIND_CORRECTED = 2;
localparam int unsigned LOG_KIND_UNCORRECTABLE = 3;

typedef enum int {
  PLACE_FIRST,
  PLACE_MIDDLE,
  PLACE_LAST,
  PLACE_DEVICE
} fault_place_e;

localparam int unsigned FAULT_PLACES = 4;

typedef struct {
  longint unsigned reads;
  longint unsigned slverr;
  longint unsigned crc;
  longint unsigned corrected;
  longint unsigned retries;
  longint worst_extra;
} fault_mode_stats_t;

function automatic string place_name(fault_place_e place);
  /*verilator no_inline_task*/
  case (place)
    PLACE_FIRST: return "first";
    PLACE_MIDDLE: return "middle";
    PLACE_LAST: return "last";
    default: return "device";
  endcase
endfunction

// Mode settings that make an eviction pick the wanted mode where it can
task automatic fault_mode_settings(rga_mode_e mode);
  case (mode)
    MODE_DEFL_1K: deflate_settings(1'b1);
    MODE_DEFL_4K: deflate_settings(1'b0);
    MODE_LZ4_4K: begin
      reg_write(REG_MODE_CTRL, 32'h20);
      reg_write(REG_MU_BLK, 32'h0);
    end
    MODE_LZ4_1K: begin
      reg_write(REG_MODE_CTRL, 32'h20);
      reg_write(REG_MU_BLK, 32'hffff);
    end
    default: begin
      reg_write(REG_MODE_CTRL, 32'h20);
      reg_write(REG_MU_BLK, 32'h0140);
    end
  endcase
endtask

// Expanded byte where a chunk starts, from the chunk lengths and segment
// count of the entry
function automatic longint unsigned chunk_start(map_entry_t entry, int unsigned chunk);
  /*verilator no_inline_task*/
  longint unsigned offset;
  offset = 0;
  for (int c = 0; c < chunk; c++) begin
    offset += entry.chunk_len[c] + CRC_BYTES * (longint'(1) << entry.seg_log2);
  end
  return offset;
endfunction

// Expanded byte the fault must cover: the first, a middle or the last
// stored byte of one chunk (chunk 1 of a four-chunk page, so it starts
// inside a stripe), CRCs included
function automatic longint unsigned fault_target(map_entry_t entry, fault_place_e place);
  /*verilator no_inline_task*/
  int unsigned chunk;
  longint unsigned first;
  longint unsigned stored;
  chunk  = (entry.mode == MODE_LZ4_4K || entry.mode == MODE_DEFL_4K) ? 0 : 1;
  first  = chunk_start(entry, chunk);
  stored = entry.chunk_len[chunk] + CRC_BYTES * (longint'(1) << entry.seg_log2);
  case (place)
    PLACE_FIRST: return first;
    PLACE_MIDDLE: return first + stored / 2;
    default: return first + stored - 1;
  endcase
endfunction

// One failed device on the stripe that holds the target byte and on every
// ECC stripe of the slab, or on the whole subchannel for PLACE_DEVICE
task automatic inject_place(map_entry_t entry, fault_place_e place, output int unsigned device,
                            output longint unsigned stripe);
  longint unsigned target;
  longint unsigned data_count;
  stripe_data_t mask;
  data_count = data_stripe_count(entry);
  if (place == PLACE_DEVICE) begin
    device = $urandom_range(DEVICES - 1);
    stripe = entry.start_stripe;
    ddr_post(entry.sub, DDR_FAIL_DEVICE, device, -1);
    @(posedge clk);
    return;
  end
  target = fault_target(entry, place);
  device = int'((target % STRIPE_BYTES) / DEVICE_BYTES);
  stripe = entry.start_stripe + target / STRIPE_BYTES;
  mask   = device_pattern(device);
  ddr_post(entry.sub, DDR_FLIP, stripe, 1, mask);
  for (longint unsigned k = data_count; k < entry.slab_class; k++) begin
    ddr_post(entry.sub, DDR_FLIP, entry.start_stripe + k, 1, mask);
  end
  @(posedge clk);
endtask

task automatic read_fault_counters(output logic [31:0] counters[5]);
  reg_read(REG_ERR_CRC, counters[0]);
  reg_read(REG_ERR_CORRECTED, counters[1]);
  reg_read(REG_ERR_UNCORRECTABLE, counters[2]);
  reg_read(REG_ERR_ECC_FETCH, counters[3]);
  reg_read(REG_ERR_POISONED, counters[4]);
endtask

// Error log after a trial whose every segment was corrected. Entries must
// name the faulted subchannel, no entry may be uncorrectable, and every
// correction must implicate the failed device.
task automatic check_fault_log(map_entry_t entry, int unsigned device, string what,
                               output int unsigned corrections);
  logic [31:0] info;
  int unsigned kind;
  corrections = 0;
  for (int k = 0; k < LOG_ENTRIES; k++) begin
    reg_read(REG_LOG_INFO + 12'(8 * k), info);
    if (!info[31]) continue;
    kind = info[27:24];
    if (info[22:20] != 3'(entry.sub)) begin
      fail($sformatf(
           "%s: log entry %0d names subchannel %0d, the fault is on %0d",
           what,
           k,
           info[22:20],
           entry.sub
           ));
    end
    if (kind == LOG_KIND_UNCORRECTABLE) begin
      fail($sformatf("%s: log entry %0d is uncorrectable", what, k));
    end
    if (kind == LOG_KIND_CORRECTED) begin
      corrections++;
      if (info[19:16] != 4'(device)) begin
        fail($sformatf(
             "%s: log entry %0d implicates device %0d, device %0d failed",
             what,
             k,
             info[19:16],
             device
             ));
      end
    end
  end
endtask

// Every line of one page read alone with one fault placement. Each read
// must return the model's data with OKAY, and its time over the same
// line's clean read counts against L+48.
task automatic fault_place_trial(longint unsigned page, map_entry_t entry, fault_place_e place,
                                 bit named, longint clean[], inout fault_mode_stats_t stats);
  rga_read_txn txn;
  logic [31:0] count_before[5];
  logic [31:0] count_after[5];
  int unsigned device;
  int unsigned corrections;
  int unsigned slverr;
  longint unsigned stripe;
  longint cycles;
  longint worst;
  string what;
  reg_write(REG_LOG_CLEAR, 32'd1);
  read_fault_counters(count_before);
  inject_place(entry, place, device, stripe);
  what = $sformatf(
      "%s page %0d, device %0d %s, fault at the %s byte of a chunk (stripe %0d)",
      mode_name(
          entry.mode
      ),
      page,
      device,
      named ? "named" : "not named",
      place_name(
          place
      ),
      stripe
  );
  if (named) reg_write(REG_ERASED_DEVICE + 12'(4 * entry.sub), 32'h100 | device);
  slverr = 0;
  worst  = 0;
  for (int line = 0; line < LINES_PER_PAGE; line++) begin
    repeat (4) @(posedge clk);
    txn = u_axi.read(line_addr(page, line), random_id());
    u_axi.wait_read(txn);
    cycles = txn.r_cycle - txn.ar_cycle;
    if (txn.resp != RESP_OKAY) slverr++;
    if (cycles - clean[line] > worst) worst = cycles - clean[line];
  end
  clear_faults();
  if (named) reg_write(REG_ERASED_DEVICE + 12'(4 * entry.sub), 32'h0);
  wait_idle();
  read_fault_counters(count_after);
  check_fault_log(entry, device, what, corrections);

  $display("fault modes: %s: %0d SLVERR, ERR_CRC +%0d, ERR_CORRECTED +%0d, ERR_ECC_FETCH +%0d,",
           what, slverr, count_after[0] - count_before[0], count_after[1] - count_before[1],
           count_after[3] - count_before[3]);
  $display("fault modes: %s: ERR_UNCORRECTABLE +%0d, ERR_POISONED +%0d, worst extra %0d cycles",
           what, count_after[2] - count_before[2], count_after[4] - count_before[4], worst);
  if (slverr != 0) fail($sformatf("%s: %0d of 64 reads not OKAY", what, slverr));
  if (count_after[0] == count_before[0]) fail($sformatf("%s: no CRC failure counted", what));
  if (count_after[3] - count_before[3] != count_after[0] - count_before[0]) begin
    fail($sformatf(
         "%s: %0d ECC fetches for %0d CRC failures",
         what,
         count_after[3] - count_before[3],
         count_after[0] - count_before[0]
         ));
  end
  if (count_after[0] != count_before[0] && count_after[1] == count_before[1]) begin
    fail($sformatf("%s: CRC failures and no corrected codeword counted", what));
  end
  if (count_after[2] != count_before[2])
    fail($sformatf("%s: uncorrectable segments counted", what));
  if (count_after[4] != count_before[4]) fail($sformatf("%s: a page was poisoned", what));
  if (count_after[1] != count_before[1] && corrections == 0) begin
    fail($sformatf("%s: corrections counted and none in the error log", what));
  end
  if (worst > longint'(LATENCY) + 48) begin
    fail($sformatf(
         "%s: a faulted read took %0d cycles over its clean time, bound L+48 %0d",
         what,
         worst,
         LATENCY + 48
         ));
  end

  stats.reads += LINES_PER_PAGE;
  stats.slverr += slverr;
  stats.crc += count_after[0] - count_before[0];
  stats.corrected += count_after[1] - count_before[1];
  if (worst > stats.worst_extra) stats.worst_extra = worst;
endtask

// Pages stored under one mode setting, the first one in the wanted mode
// read clean and then with every fault placement, not named and named
task automatic fault_mode_run(rga_mode_e mode, longint unsigned first, content_e kinds[],
                              output fault_mode_stats_t stats);
  rga_mode_e wanted[] = '{mode};
  longint chosen[];
  longint clean[];
  longint cycles;
  map_entry_t entry;
  logic [31:0] retries_before;
  logic [31:0] retries_after;
  stats = '{default: 0};
  fault_mode_settings(mode);
  foreach (kinds[k]) write_page(first + k, kinds[k], 3100 + first + k);
  drain();
  pick_pages(first, kinds.size(), wanted, chosen);
  if (chosen[0] < 0) return;
  entry = entry_of(chosen[0]);

  // Clean time of every line, with the map line cached by the first read
  clean = new[LINES_PER_PAGE];
  timed_read(chosen[0], 0, cycles);
  for (int line = 0; line < LINES_PER_PAGE; line++) timed_read(chosen[0], line, clean[line]);

  reg_read(REG_ERR_RETRY, retries_before);
  for (int named = 0; named < 2; named++) begin
    for (int place = 0; place < FAULT_PLACES; place++) begin
      fault_place_trial(chosen[0], entry, fault_place_e'(place), named != 0, clean, stats);
    end
  end
  reg_read(REG_ERR_RETRY, retries_after);
  stats.retries = retries_after - retries_before;
endtask

task automatic top_fault_every_mode();
  content_e compressible[4] = '{KIND_QUARTER_SELF, KIND_WORDS, KIND_REPEATED, KIND_SPARSE};
  content_e random[2] = '{KIND_RANDOM, KIND_RANDOM};
  rga_mode_e modes[5] = '{MODE_RAW, MODE_LZ4_1K, MODE_LZ4_4K, MODE_DEFL_1K, MODE_DEFL_4K};
  fault_mode_stats_t stats[5];
  faults_injected = 1'b1;
  foreach (modes[m]) begin
    if (modes[m] == MODE_RAW) fault_mode_run(modes[m], 8 * m, random, stats[m]);
    else fault_mode_run(modes[m], 8 * m, compressible, stats[m]);
  end
  fault_mode_settings(MODE_RAW);
  foreach (modes[m]) begin
    $display(
        "figure: fault every mode %s: %0d reads, %0d SLVERR, ERR_CRC +%0d, ERR_CORRECTED +%0d, ERR_RETRY +%0d, worst extra %0d (bound L+48 %0d)",
        mode_name(modes[m]), stats[m].reads, stats[m].slverr, stats[m].crc, stats[m].corrected,
        stats[m].retries, stats[m].worst_extra, LATENCY + 48);
  end
endtask
