// Fault-injection campaign

typedef enum int {
  FAULT_SINGLE,
  FAULT_NAMED,
  FAULT_SOFT,
  FAULT_DOUBLE
} fault_kind_e;

localparam int unsigned CAMPAIGN_PAGES_PER_ROUND = 6;
localparam int unsigned CAMPAIGN_SOFT_ERRORS = 16;

function automatic string fault_kind_name(fault_kind_e kind);
  /*verilator no_inline_task*/
  case (kind)
    FAULT_SINGLE: return "single";
    FAULT_NAMED: return "named";
    FAULT_SOFT: return "soft";
    default: return "double";
  endcase
endfunction

// Every byte of one device, each flipped with a nonzero pattern
function automatic stripe_data_t campaign_device_mask(int unsigned device);
  /*verilator no_inline_task*/
  stripe_data_t mask;
  mask = '0;
  for (int b = 0; b < DEVICE_BYTES; b++) begin
    mask[8*(DEVICE_BYTES*device+b)+:8] = 8'($urandom_range(255, 1));
  end
  return mask;
endfunction

// Mode settings of a round: LZ4 by the rule, LZ4 forced to 1K and to 4K,
// and Deflate forced to 1K and to 4K. Raw pages come from random content.
task automatic campaign_settings(int unsigned round);
  logic [31:0] segments;
  segments = 32'(round % 3) << 4;
  case (round % 5)
    0: begin
      reg_write(REG_MODE_CTRL, segments);
      reg_write(REG_MU_BLK, 32'h0140);
    end
    1: begin
      reg_write(REG_MODE_CTRL, segments);
      reg_write(REG_MU_BLK, 32'hffff);
    end
    2: begin
      reg_write(REG_MODE_CTRL, segments);
      reg_write(REG_MU_BLK, 32'h0);
    end
    default: begin
      reg_write(REG_MODE_CTRL, segments | 32'h1);
      reg_write(REG_PHI, 32'hff);
      reg_write(REG_MU_HUFF, 32'hffff);
      reg_write(REG_MU_BLK, round % 5 == 3 ? 32'hffff : 32'h0);
    end
  endcase
endtask

task automatic read_error_counters(output logic [31:0] counters[3]);
  reg_read(REG_ERR_CRC, counters[0]);
  reg_read(REG_ERR_CORRECTED, counters[1]);
  reg_read(REG_ERR_UNCORRECTABLE, counters[2]);
endtask

// One trial: sticky read faults on a stored page's slab, every line read,
// and the log the reference side judges. Every line may return SLVERR as
// far as the page model is concerned, so only corrupt data fails here.
task automatic campaign_trial(longint unsigned page, fault_kind_e kind, int unsigned trial);
  map_entry_t entry;
  stripe_data_t masks[];
  rga_read_txn reads[$];
  logic [31:0] counts_before[3];
  logic [31:0] counts_after[3];
  int unsigned device;
  int unsigned second;
  int unsigned stripe;
  int unsigned position;
  int unsigned count;
  int erased;
  bit correct;
  entry = entry_of(page);
  masks = new[entry.slab_class];
  foreach (masks[k]) masks[k] = '0;
  device = $urandom_range(DEVICES - 1);
  second = (device + 1 + $urandom_range(DEVICES - 2)) % DEVICES;
  erased = kind == FAULT_NAMED ? int'(device) : -1;
  case (kind)
    FAULT_SINGLE, FAULT_NAMED: foreach (masks[k]) masks[k] = campaign_device_mask(device);
    FAULT_DOUBLE: begin
      foreach (masks[k]) masks[k] = campaign_device_mask(device) | campaign_device_mask(second);
    end
    default: begin
      count = $urandom_range(CAMPAIGN_SOFT_ERRORS, 1);
      for (int e = 0; e < count; e++) begin
        stripe = $urandom_range(entry.slab_class - 1);
        position = $urandom_range(STRIPE_BYTES - 1);
        masks[stripe][8*position+:8] = 8'($urandom_range(255, 1));
      end
    end
  endcase

  // Trial record, then the clean stripes and masks from the DDR5 models
  $fwrite(campaign_fd, "T %0d %s %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", trial,
          fault_kind_name(kind), page, entry.mode, entry.seg_log2, entry.sub, entry.start_stripe,
          entry.slab_class, entry.chunk_len[0], entry.chunk_len[1], entry.chunk_len[2],
          entry.chunk_len[3], erased);
  foreach (masks[k]) ddr_post(entry.sub, DDR_LOG_STRIPE, entry.start_stripe + k, k, masks[k]);
  repeat (2) @(posedge clk);

  read_error_counters(counts_before);
  model.poison_allowed[page] = 1'b1;
  model.touched[page] = 1'b1;
  if (erased >= 0) reg_write(REG_ERASED_DEVICE + 12'(4 * entry.sub), 32'h100 | device);
  foreach (masks[k]) begin
    if (masks[k] != '0) ddr_post(entry.sub, DDR_FLIP, entry.start_stripe + k, 1, masks[k]);
  end
  repeat (2) @(posedge clk);
  for (int line = 0; line < LINES_PER_PAGE; line++) begin
    reads.push_back(u_axi.read(line_addr(page, line), random_id()));
  end

  // Fills and evictions that a poison request starts also see the faults
  wait_idle();
  ddr_post_all(DDR_CLEAR_FAULTS);
  if (erased >= 0) reg_write(REG_ERASED_DEVICE + 12'(4 * entry.sub), 32'h0);
  repeat (2) @(posedge clk);
  read_error_counters(counts_after);

  foreach (reads[line]) begin
    correct = 1'b0;
    if (reads[line].resp == RESP_OKAY) begin
      foreach (reads[line].candidates[c]) begin
        if (reads[line].data == reads[line].candidates[c]) correct = 1'b1;
      end
    end
    $fwrite(
        campaign_fd, "R %0d %s %0d\n", line,
        reads[line].resp == RESP_OKAY ? "OKAY" : reads[line].resp == RESP_SLVERR ? "SLVERR" : $sformatf
        ("RESP%0d", reads[line].resp), correct);
  end
  $fwrite(campaign_fd, "E %0d %0d %0d\n", counts_after[0] - counts_before[0],
          counts_after[1] - counts_before[1], counts_after[2] - counts_before[2]);
  $fflush(campaign_fd);
endtask

// Rounds of fresh pages, each stored under one mode setting and drained,
// then one trial per stored page with the fault kinds in turn
task automatic top_fault_campaign();
  content_e kinds[CAMPAIGN_PAGES_PER_ROUND] = '{
      KIND_RANDOM,
      KIND_WORDS,
      KIND_QUARTER_SELF,
      KIND_REPEATED,
      KIND_SPARSE,
      KIND_WORDS
  };
  int unsigned rounds;
  int unsigned trial;
  longint unsigned page;
  if (!$value$plusargs("CAMPAIGN_ROUNDS=%d", rounds)) rounds = 10;
  campaign_fd = $fopen($sformatf("%s.campaign", run_name), "w");
  faults_injected = 1'b1;
  trial = 0;
  for (int unsigned round = 0; round < rounds; round++) begin
    campaign_settings(round);
    for (int p = 0; p < CAMPAIGN_PAGES_PER_ROUND; p++) begin
      page = CAMPAIGN_PAGES_PER_ROUND * round + p;
      write_page(page, kinds[p], $urandom());
    end
    drain();
    for (int p = 0; p < CAMPAIGN_PAGES_PER_ROUND; p++) begin
      page = CAMPAIGN_PAGES_PER_ROUND * round + p;
      if (entry_of(page).mode == MODE_ZERO) continue;
      campaign_trial(page, fault_kind_e'(trial % 4), trial);
      trial++;
    end
    $display("campaign: round %0d done, %0d trials", round, trial);
  end
  $fclose(campaign_fd);
  campaign_fd = 0;
endtask
