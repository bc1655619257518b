// Top-level testbench of rga_top, one test per run picked with +TEST=<name>
module rga_top_tb
  import rga_pkg::*;
  import rga_top_tb_pkg::*;
#(
    parameter rga_cfg_t CFG = CFG_DEFAULT,
    parameter int unsigned LATENCY = 40,
    parameter longint unsigned WATCHDOG_CYCLES = 2_000_000
);

  localparam int unsigned N_SUB = CFG.subchannels;
  localparam int unsigned ADDR_WIDTH = CFG.host_addr_width;
  localparam longint unsigned HOST_PAGES = 64'd1 << CFG.page_width;
  localparam longint unsigned SLAB_BASE = (HOST_PAGES + 4 * N_SUB - 1) / (4 * N_SUB);
  localparam longint unsigned SLAB_STRIPES = 16384;

  logic clk;
  logic rst_n;
  logic master_rst_n;
  logic irq;

  // Host port
  axi_id_t s_axi_awid;
  logic [ADDR_WIDTH-1:0] s_axi_awaddr;
  logic [7:0] s_axi_awlen;
  logic [2:0] s_axi_awsize;
  logic [1:0] s_axi_awburst;
  logic s_axi_awlock;
  logic [3:0] s_axi_awcache;
  logic [2:0] s_axi_awprot;
  logic [3:0] s_axi_awqos;
  logic s_axi_awvalid;
  logic s_axi_awready;
  line_data_t s_axi_wdata;
  line_mask_t s_axi_wstrb;
  logic s_axi_wlast;
  logic s_axi_wvalid;
  logic s_axi_wready;
  axi_id_t s_axi_bid;
  logic [1:0] s_axi_bresp;
  logic s_axi_bvalid;
  logic s_axi_bready;
  axi_id_t s_axi_arid;
  logic [ADDR_WIDTH-1:0] s_axi_araddr;
  logic [7:0] s_axi_arlen;
  logic [2:0] s_axi_arsize;
  logic [1:0] s_axi_arburst;
  logic s_axi_arlock;
  logic [3:0] s_axi_arcache;
  logic [2:0] s_axi_arprot;
  logic [3:0] s_axi_arqos;
  logic s_axi_arvalid;
  logic s_axi_arready;
  axi_id_t s_axi_rid;
  line_data_t s_axi_rdata;
  logic [1:0] s_axi_rresp;
  logic s_axi_rlast;
  logic s_axi_rvalid;
  logic s_axi_rready;

  // Register port
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [APB_ADDR_WIDTH-1:0] apb_paddr;
  logic [APB_DATA_WIDTH-1:0] apb_pwdata;
  logic [3:0] apb_pstrb;
  logic [2:0] apb_pprot;
  logic apb_pready;
  logic [APB_DATA_WIDTH-1:0] apb_prdata;
  logic apb_pslverr;

  // Stripe ports
  logic stripe_cmd_valid[N_SUB];
  logic stripe_cmd_ready[N_SUB];
  stripe_cmd_t stripe_cmd[N_SUB];
  stripe_data_t stripe_cmd_wdata[N_SUB];
  logic stripe_rsp_valid[N_SUB];
  stripe_rsp_t stripe_rsp[N_SUB];

  rga_top #(
      .CFG(CFG)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axi_awid(s_axi_awid),
      .s_axi_awaddr(s_axi_awaddr),
      .s_axi_awlen(s_axi_awlen),
      .s_axi_awsize(s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awlock(s_axi_awlock),
      .s_axi_awcache(s_axi_awcache),
      .s_axi_awprot(s_axi_awprot),
      .s_axi_awqos(s_axi_awqos),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata(s_axi_wdata),
      .s_axi_wstrb(s_axi_wstrb),
      .s_axi_wlast(s_axi_wlast),
      .s_axi_wvalid(s_axi_wvalid),
      .s_axi_wready(s_axi_wready),
      .s_axi_bid(s_axi_bid),
      .s_axi_bresp(s_axi_bresp),
      .s_axi_bvalid(s_axi_bvalid),
      .s_axi_bready(s_axi_bready),
      .s_axi_arid(s_axi_arid),
      .s_axi_araddr(s_axi_araddr),
      .s_axi_arlen(s_axi_arlen),
      .s_axi_arsize(s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arlock(s_axi_arlock),
      .s_axi_arcache(s_axi_arcache),
      .s_axi_arprot(s_axi_arprot),
      .s_axi_arqos(s_axi_arqos),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid(s_axi_rid),
      .s_axi_rdata(s_axi_rdata),
      .s_axi_rresp(s_axi_rresp),
      .s_axi_rlast(s_axi_rlast),
      .s_axi_rvalid(s_axi_rvalid),
      .s_axi_rready(s_axi_rready),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_pprot(apb_pprot),
      .apb_pready(apb_pready),
      .apb_prdata(apb_prdata),
      .apb_pslverr(apb_pslverr),
      .irq(irq),
      .stripe_cmd_valid(stripe_cmd_valid),
      .stripe_cmd_ready(stripe_cmd_ready),
      .stripe_cmd(stripe_cmd),
      .stripe_cmd_wdata(stripe_cmd_wdata),
      .stripe_rsp_valid(stripe_rsp_valid),
      .stripe_rsp(stripe_rsp)
  );

  rga_top_axi_master #(
      .ADDR_WIDTH(ADDR_WIDTH)
  ) u_axi (
      .clk(clk),
      .rst_n(master_rst_n),
      .s_axi_awid(s_axi_awid),
      .s_axi_awaddr(s_axi_awaddr),
      .s_axi_awlen(s_axi_awlen),
      .s_axi_awsize(s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awlock(s_axi_awlock),
      .s_axi_awcache(s_axi_awcache),
      .s_axi_awprot(s_axi_awprot),
      .s_axi_awqos(s_axi_awqos),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata(s_axi_wdata),
      .s_axi_wstrb(s_axi_wstrb),
      .s_axi_wlast(s_axi_wlast),
      .s_axi_wvalid(s_axi_wvalid),
      .s_axi_wready(s_axi_wready),
      .s_axi_bid(s_axi_bid),
      .s_axi_bresp(s_axi_bresp),
      .s_axi_bvalid(s_axi_bvalid),
      .s_axi_bready(s_axi_bready),
      .s_axi_arid(s_axi_arid),
      .s_axi_araddr(s_axi_araddr),
      .s_axi_arlen(s_axi_arlen),
      .s_axi_arsize(s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arlock(s_axi_arlock),
      .s_axi_arcache(s_axi_arcache),
      .s_axi_arprot(s_axi_arprot),
      .s_axi_arqos(s_axi_arqos),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid(s_axi_rid),
      .s_axi_rdata(s_axi_rdata),
      .s_axi_rresp(s_axi_rresp),
      .s_axi_rlast(s_axi_rlast),
      .s_axi_rvalid(s_axi_rvalid),
      .s_axi_rready(s_axi_rready)
  );

  rga_top_apb_master u_apb (
      .clk(clk),
      .rst_n(rst_n),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_pprot(apb_pprot),
      .apb_pready(apb_pready),
      .apb_prdata(apb_prdata),
      .apb_pslverr(apb_pslverr)
  );

  // DDR5 model controls. Generate instances cannot be indexed by a variable,
  // so tests post requests here and each instance applies its own.
  typedef enum int {
    DDR_LATENCY,
    DDR_READY,
    DDR_JITTER,
    DDR_FAIL_DEVICE,
    DDR_FLIP,
    DDR_CORRUPT,
    DDR_CLEAR_FAULTS,
    DDR_ADD_ECC,
    DDR_REMOVE_ECC,
    DDR_CLEAR_COUNTERS,
    DDR_TRACE_OPEN,
    DDR_TRACE_CLOSE,
    DDR_DUMP,
    DDR_LOG_STRIPE,
    DDR_CONFLICT
  } ddr_op_e;

  typedef struct {
    ddr_op_e kind;
    longint value;
    longint extra;
    stripe_data_t mask;
  } ddr_request_t;

  ddr_request_t ddr_requests[N_SUB][$];
  longint unsigned ddr_reads[N_SUB];
  longint unsigned ddr_writes[N_SUB];
  longint unsigned ddr_ecc_reads[N_SUB];
  integer dump_fd;
  integer campaign_fd = 0;
  string run_name;

  localparam int unsigned CONFLICT_CYCLES = 16;

  for (genvar s = 0; s < N_SUB; s++) begin : g_sub
    rga_ddr5_model #(
        .LATENCY(LATENCY),
        .BANKS(32),
        .COLUMN_BITS(0),
        .CONFLICT_PENALTY(CONFLICT_CYCLES),
        .BANK_BUSY(4),
        .JITTER(0),
        .READY_PERCENT(100),
        .WRITE_QUEUE_DEPTH(32),
        .UNWRITTEN_ZERO(1'b0),
        .SUB(s),
        .SEED(1000 + s)
    ) u_model (
        .clk(clk),
        .rst_n(rst_n),
        .stripe_cmd_valid(stripe_cmd_valid[s]),
        .stripe_cmd_ready(stripe_cmd_ready[s]),
        .stripe_cmd(stripe_cmd[s]),
        .stripe_cmd_wdata(stripe_cmd_wdata[s]),
        .stripe_rsp_valid(stripe_rsp_valid[s]),
        .stripe_rsp(stripe_rsp[s])
    );

    always @(posedge clk) begin
      ddr_request_t request;
      while (ddr_requests[s].size() != 0) begin
        request = ddr_requests[s].pop_front();
        case (request.kind)
          DDR_LATENCY: u_model.set_latency(int'(request.value));
          DDR_READY: u_model.set_ready_percent(int'(request.value));
          DDR_JITTER: u_model.set_jitter(int'(request.value));
          DDR_FAIL_DEVICE: u_model.fail_device(int'(request.value), int'(request.extra));
          DDR_FLIP:
          u_model.flip_bits(stripe_addr_t'(request.value), request.mask, request.extra != 0);
          DDR_CORRUPT: begin
            u_model.backdoor_write(stripe_addr_t'(request.value), u_model.backdoor_read(
                                   stripe_addr_t'(request.value)) ^ request.mask);
          end
          DDR_CLEAR_FAULTS: u_model.clear_faults();
          DDR_ADD_ECC: u_model.add_ecc_region(stripe_addr_t'(request.value), request.extra);
          DDR_REMOVE_ECC: u_model.remove_ecc_region(stripe_addr_t'(request.value));
          DDR_CLEAR_COUNTERS: u_model.clear_counters();
          DDR_CONFLICT: u_model.set_conflict_penalty(int'(request.value));
          DDR_TRACE_OPEN: u_model.open_trace($sformatf("%s.trace%0d", run_name, s));
          DDR_TRACE_CLOSE: u_model.close_trace();
          DDR_DUMP: u_model.dump_memory(dump_fd);
          DDR_LOG_STRIPE: begin
            $fwrite(campaign_fd, "S %0d %0160h %0160h\n", request.extra, u_model.backdoor_read(
                    stripe_addr_t'(request.value)), request.mask);
          end
          default: ;
        endcase
      end
      ddr_reads[s] = u_model.reads_total;
      ddr_writes[s] = u_model.writes_total;
      ddr_ecc_reads[s] = u_model.ecc_reads_total;
    end
  end

  function automatic void ddr_post(int unsigned sub, ddr_op_e kind, longint value = 0,
                                   longint extra = 0, stripe_data_t mask = '0);
    ddr_request_t request;
    request.kind  = kind;
    request.value = value;
    request.extra = extra;
    request.mask  = mask;
    ddr_requests[sub].push_back(request);
  endfunction

  function automatic void ddr_post_all(ddr_op_e kind, longint value = 0, longint extra = 0);
    for (int s = 0; s < N_SUB; s++) ddr_post(s, kind, value, extra);
  endfunction

  // Map-table snoop: a copy of every map-table stripe written, and the ECC
  // region of every entry handed to the DDR5 model of its subchannel
  stripe_data_t map_mirror[longint unsigned];
  longint unsigned ecc_region_of[longint unsigned];

  function automatic map_entry_t entry_of(longint unsigned page);
    longint unsigned group;
    longint unsigned key;
    group = page / MAP_ENTRIES_PER_STRIPE;
    key   = ((group % N_SUB) << STRIPE_ADDR_WIDTH) | (group / N_SUB);
    if (!map_mirror.exists(key)) return '0;
    return map_entry_t'(map_mirror[key][MAP_ENTRY_BYTES*8*(page%MAP_ENTRIES_PER_STRIPE)+:128]);
  endfunction

  function automatic longint unsigned data_stripe_count(map_entry_t entry);
    longint unsigned chunks;
    longint unsigned expanded;
    longint unsigned codeword_count;
    chunks   = (entry.mode == MODE_LZ4_4K || entry.mode == MODE_DEFL_4K) ? 1 : 4;
    expanded = 0;
    for (int c = 0; c < chunks; c++) expanded += entry.chunk_len[c];
    expanded += CRC_BYTES * (longint'(1) << entry.seg_log2) * chunks;
    codeword_count = (expanded + CODEWORD_DATA_BYTES - 1) / CODEWORD_DATA_BYTES;
    return (CODEWORD_DATA_BYTES * codeword_count + STRIPE_BYTES - 1) / STRIPE_BYTES;
  endfunction

  function automatic void snoop_map_write(int unsigned sub, stripe_addr_t stripe,
                                          stripe_data_t data);
    longint unsigned page;
    longint unsigned data_count;
    longint unsigned old;
    map_entry_t entry;
    map_mirror[(longint'(sub)<<STRIPE_ADDR_WIDTH)|stripe] = data;
    for (int slot = 0; slot < MAP_ENTRIES_PER_STRIPE; slot++) begin
      page  = (longint'(stripe) * N_SUB + sub) * MAP_ENTRIES_PER_STRIPE + slot;
      entry = map_entry_t'(data[MAP_ENTRY_BYTES*8*slot+:128]);
      if (ecc_region_of.exists(page)) begin
        old = ecc_region_of[page];
        ddr_post(int'(old >> STRIPE_ADDR_WIDTH), DDR_REMOVE_ECC, longint'(old[31:0]));
        ecc_region_of.delete(page);
      end
      if (entry.mode != MODE_ZERO && entry.sub < N_SUB) begin
        data_count = data_stripe_count(entry);
        ddr_post(entry.sub, DDR_ADD_ECC, entry.start_stripe + data_count,
                 entry.slab_class - data_count);
        ecc_region_of[page] = (longint'(entry.sub) << STRIPE_ADDR_WIDTH) |
            (entry.start_stripe + data_count);
      end
    end
  endfunction

  // Stripe reads seen at the ports, map table and slab areas apart. The
  // map table ends at the SLAB_BASE of the configured capacity, which
  // start-up sets when a test runs at less than the whole capacity.
  longint unsigned slab_base = SLAB_BASE;
  longint unsigned map_stripe_reads[N_SUB];
  longint unsigned map_stripe_writes[N_SUB];
  longint unsigned slab_stripe_reads[N_SUB];

  for (genvar s = 0; s < N_SUB; s++) begin : g_snoop
    always @(posedge clk) begin
      if (rst_n && stripe_cmd_valid[s] && stripe_cmd_ready[s]) begin
        if (stripe_cmd[s].op == STRIPE_WRITE && stripe_cmd[s].addr < slab_base) begin
          snoop_map_write(s, stripe_cmd[s].addr, stripe_cmd_wdata[s]);
          map_stripe_writes[s] <= map_stripe_writes[s] + 1;
        end
        if (stripe_cmd[s].op == STRIPE_READ && stripe_cmd[s].addr < slab_base) begin
          map_stripe_reads[s] <= map_stripe_reads[s] + 1;
        end
        if (stripe_cmd[s].op == STRIPE_READ && stripe_cmd[s].addr >= slab_base) begin
          slab_stripe_reads[s] <= slab_stripe_reads[s] + 1;
        end
      end
    end
  end

  function automatic longint unsigned stripe_reads_total(bit map_table);
    longint unsigned total;
    total = 0;
    for (int s = 0; s < N_SUB; s++) total += map_table ? map_stripe_reads[s] : slab_stripe_reads[s];
    return total;
  endfunction

  // Clock, watchdogs
  longint unsigned cycle = 0;
  int unsigned errors = 0;
  bit faults_injected = 0;

  // The clock starts late so that rst_n has a falling edge before the first
  // rising one, to avoid relying on the reset value at time zero
  initial begin
    clk = 1'b0;
    #2;
    forever #1 clk = ~clk;
  end

  // Every test runs within its own cycle budget (test_budget), and the host
  // master fails a run whose open requests stop completing. The budget is
  // the whole run, start-up and final drain included.
  longint unsigned cycle_budget = WATCHDOG_CYCLES;
  string test_name = "";

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle == cycle_budget) begin
      $display("FAIL: watchdog: %s spent its budget of %0d cycles", test_name, cycle_budget);
      report_hang();
      $fatal(1);
    end
  end

  function automatic void fail(string text);
    errors++;
    $display("FAIL: %s", text);
    $fflush();
  endfunction

  // Stripe ports quiet in reset; the host and register ports are checked
  // by the bound port checker
  for (genvar s = 0; s < N_SUB; s++) begin : g_reset_check
    always @(posedge clk) begin
      if (!rst_n && stripe_cmd_valid[s]) fail($sformatf("stripe port %0d active during reset", s));
    end
  end

  `include "rga_top_tests.svh"

  // What a hung run was doing when a watchdog fired
  function automatic void report_hang();
    if (step_busy) begin
      $display("hang: step %s (%s) running since cycle %0d", step_now.kind.name(), step_now.what,
               step_start_cycle);
    end else begin
      $display("hang: no step running, %0d of %0d steps done", steps_done, steps_posted);
    end
    u_axi.report_open();
  endfunction

  // Cycle budget of each test on the reduced build, the whole run included,
  // at about twice its measured length. The shipped builds scale it by
  // their frame count, because most tests size their page sets by it, and
  // never go past WATCHDOG_CYCLES. +CYCLE_BUDGET replaces it for one run.
  localparam longint unsigned BUDGET_FRAMES = 16;
  localparam longint unsigned DEFAULT_BUDGET = 1_000_000;

  function automatic longint unsigned test_budget(string name);
    longint unsigned budget;
    if ($value$plusargs("CYCLE_BUDGET=%d", budget)) return budget;
    case (name)
      "top_csr": budget = 100_000;
      "top_poison_raw_page": budget = 100_000;
      "top_map_stripe_fault": budget = 100_000;
      "top_fault_latency": budget = 100_000;
      "top_reset_mid_command": budget = 100_000;
      "top_command_first_cycle": budget = 100_000;
      "top_fault_misnamed_device": budget = 100_000;
      "top_init_half_write": budget = 100_000;
      "top_same_line_order": budget = 100_000;
      "top_two_device_fault": budget = 100_000;
      "top_poisoned_page_write": budget = 100_000;
      "top_flush_poison": budget = 100_000;
      "top_flush_invalidate_idle": budget = 100_000;
      "top_write_read": budget = 150_000;
      "top_write_waits_frame": budget = 150_000;
      "top_deflate_single_symbol": budget = 150_000;
      "top_old_slab_read": budget = 150_000;
      "top_evict_pressure": budget = 150_000;
      "top_flush_slab_full": budget = 150_000;
      "top_zero_range_during_flush": budget = 200_000;
      "top_partial_write": budget = 200_000;
      "top_flush_evict_fill": budget = 200_000;
      "top_flush_write_mid": budget = 300_000;
      "top_deflate_idle_latency": budget = 300_000;
      "top_evict_write_race": budget = 400_000;
      "top_loaded_latency": budget = 400_000;
      "top_crc_stripe_boundary": budget = 500_000;
      "top_fill_starvation": budget = 700_000;
      "top_fault_under_load": budget = 800_000;
      "top_commands": budget = 800_000;
      "top_scrub": budget = 900_000;
      "top_flush_under_traffic": budget = 1_300_000;
      "top_read_tag_reuse": budget = 400_000;
      "top_poison_during_flush": budget = 400_000;
      "top_fault_every_mode": budget = 1_300_000;
      "top_zero_range_evict_race": budget = 1_500_000;
      "top_poison_raw_convert": budget = 100_000;
      "top_free_stripes": budget = 100_000;
      "top_loaded_mixed": budget = 120_000;
      "top_fault_deflate4k": budget = 25_000;
      "top_fault_log_device": budget = 10_000;
      "top_loaded_crowded": budget = 60_000;
      "top_loaded_crowded_drawn": budget = 60_000;
      "top_loaded_one_subchannel": budget = 60_000;
      "top_fault_lz4k_tail": budget = 150_000;
      "top_fault_deflate4k_slab": budget = 120_000;
      default: budget = DEFAULT_BUDGET;
    endcase
    if (CFG.frames > BUDGET_FRAMES) budget = budget * CFG.frames / BUDGET_FRAMES;
    return (budget < WATCHDOG_CYCLES) ? budget : WATCHDOG_CYCLES;
  endfunction

endmodule
