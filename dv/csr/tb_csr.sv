// Register block test against a cycle model of the register map
module tb_csr;
  import rga_pkg::*;
  import rga_csr_pkg::*;

  localparam rga_cfg_t CFG = CFG_DEFAULT;
  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned MAX_WAIT_STATES = 2;

  // Build figures as the register map lists them
`ifdef RGA_BUILD_SMALL
  localparam string BUILD_NAME = "Small";
  localparam int unsigned SUBS = 4;
  localparam logic [31:0] BUILD_WORD = 32'h0002_2424;
  localparam logic [31:0] PAGES = 32'h0400_0000;
  localparam logic [31:0] FRAME_COUNT = 32'd64;
  localparam logic [31:0] ENTRIES = 32'd16384;
  localparam logic [31:0] FREE_FRAME_LOW_DEFAULT = 32'd8;
  localparam logic [31:0] SLAB_BASE_DEFAULT = 32'h0040_0000;
`else
  localparam string BUILD_NAME = "Large";
  localparam int unsigned SUBS = 8;
  localparam logic [31:0] BUILD_WORD = 32'h0001_4848;
  localparam logic [31:0] PAGES = 32'h1000_0000;
  localparam logic [31:0] FRAME_COUNT = 32'd256;
  localparam logic [31:0] ENTRIES = 32'd65536;
  localparam logic [31:0] FREE_FRAME_LOW_DEFAULT = 32'd32;
  localparam logic [31:0] SLAB_BASE_DEFAULT = 32'h0080_0000;
`endif

  logic clk;
  logic rst_n;
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [11:0] apb_paddr;
  logic [31:0] apb_pwdata;
  logic [3:0] apb_pstrb;
  logic [2:0] apb_pprot;
  logic apb_pready;
  logic [31:0] apb_prdata;
  logic apb_pslverr;
  logic irq;
  csr_cfg_t csr_unit_cfg;
  logic csr_cmd_valid;
  logic cmd_csr_ready;
  csr_cmd_t csr_cmd;
  logic cmd_csr_done;
  logic csr_host_init_busy;
  logic csr_unit_init_done;
  logic unit_csr_ready;
  logic unit_csr_idle;
  stripe_addr_t [MAX_SUBCHANNELS-1:0] alloc_csr_free_stripes;
  logic [15:0] pbuf_csr_free_frames;
  csr_strobe_t unit_csr_strobe;

  rga_csr #(
      .CFG(CFG)
  ) dut (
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
      .apb_pslverr(apb_pslverr),
      .irq(irq),
      .csr_unit_cfg(csr_unit_cfg),
      .csr_cmd_valid(csr_cmd_valid),
      .cmd_csr_ready(cmd_csr_ready),
      .csr_cmd(csr_cmd),
      .cmd_csr_done(cmd_csr_done),
      .csr_host_init_busy(csr_host_init_busy),
      .csr_unit_init_done(csr_unit_init_done),
      .unit_csr_ready(unit_csr_ready),
      .unit_csr_idle(unit_csr_idle),
      .alloc_csr_free_stripes(alloc_csr_free_stripes),
      .pbuf_csr_free_frames(pbuf_csr_free_frames),
      .unit_csr_strobe(unit_csr_strobe)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  int unsigned errors;
  longint cycles;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog expired");
      $fatal(1);
    end
  end

  task automatic fail(input string message);
    $display("FAIL [%0d]: %s", cycles, message);
    errors++;
  endtask

  // ---------------------------------------------------------------------
  // Model of the register map
  // ---------------------------------------------------------------------
  typedef struct {
    bit valid;
    bit [1:0] segment;
    bit [3:0] source;
    bit [3:0] device;
    bit [2:0] sub;
    bit [3:0] kind;
    bit [31:0] stripe;
  } log_entry_t;

  bit m_deflate;
  bit [1:0] m_seg_log2;
  bit [15:0] m_mu_blk;
  bit [15:0] m_mu_huff;
  bit [7:0] m_phi;
  bit [15:0] m_free_frame_low;
  bit [31:0] m_scrub;
  bit [31:0] m_host_pages;
  bit [31:0] m_capacity_low;
  bit [31:0] m_corrected_threshold;
  bit [11:0] m_dram_latency;
  bit [31:0] m_slab_limit[8];
  bit [3:0] m_erased_device[8];
  bit m_erased_valid[8];
  bit [31:0] m_zero_start;
  bit [31:0] m_zero_count;
  bit [4:0] m_int_enable;
  bit [4:0] m_int_raw;
  bit m_busy;
  bit [3:0] m_last;
  bit m_cmd_valid;
  bit [3:0] m_cmd_kind;
  bit [31:0] m_cmd_start;
  bit [31:0] m_cmd_count;
  bit m_init_done;
  bit [31:0] m_err[9];
  bit [31:0] m_pages[6];
  bit [47:0] m_bytes[6];
  bit [47:0] m_reads[6];
  bit [15:0] m_bytes_high[6];
  bit [15:0] m_reads_high[6];
  log_entry_t m_log[4];
  bit m_capacity_status;
  bit m_corrected_reached;
  csr_stat_event_t m_stat_pipe[2];
  bit m_stat_pipe_valid[2];

  task automatic model_reset();
    m_deflate = 0;
    m_seg_log2 = 2;
    m_mu_blk = 16'h0140;
    m_mu_huff = 16'h0100;
    m_phi = 8'h40;
    m_free_frame_low = FREE_FRAME_LOW_DEFAULT[15:0];
    m_scrub = 0;
    m_host_pages = PAGES;
    m_capacity_low = 0;
    m_corrected_threshold = 0;
    m_dram_latency = 12'd64;
    for (int s = 0; s < 8; s++) begin
      m_slab_limit[s] = 0;
      m_erased_device[s] = 0;
      m_erased_valid[s] = 0;
    end
    m_zero_start = 0;
    m_zero_count = 0;
    m_int_enable = 0;
    m_int_raw = 0;
    m_busy = 0;
    m_last = 0;
    m_cmd_valid = 0;
    m_cmd_kind = 0;
    m_cmd_start = 0;
    m_cmd_count = 0;
    m_init_done = 0;
    for (int i = 0; i < 9; i++) m_err[i] = 0;
    for (int m = 0; m < 6; m++) begin
      m_pages[m] = 0;
      m_bytes[m] = 0;
      m_reads[m] = 0;
      m_bytes_high[m] = 0;
      m_reads_high[m] = 0;
    end
    for (int k = 0; k < 4; k++) m_log[k] = '{default: 0};
    m_capacity_status = 0;
    m_corrected_reached = 0;
    m_stat_pipe[0] = '0;
    m_stat_pipe[1] = '0;
    m_stat_pipe_valid[0] = 0;
    m_stat_pipe_valid[1] = 0;
  endtask

  function automatic bit [31:0] model_slab_base();
    longint unsigned shares = 4 * SUBS;
    return 32'((longint'(m_host_pages) + shares - 1) / shares);
  endfunction

  function automatic int popcount4(input bit [3:0] value);
    return int'(value[0]) + int'(value[1]) + int'(value[2]) + int'(value[3]);
  endfunction

  // Read value and refusal of an access, from the register tables
  function automatic void model_access(input bit write, input bit [11:0] addr,
                                       input bit [31:0] data, input bit [3:0] strb,
                                       output bit refused, output bit [31:0] value);
    bit mapped = 0;
    bit writable = 0;
    bit rule_ok = 1;
    int s;
    int m;
    int word;
    int k;
    value = 0;
    s = int'(addr[4:2]);
    if (addr[1:0] == 0) begin
      if (addr == 12'h000) begin
        mapped = 1;
        value  = 32'h5247_0100;
      end else if (addr == 12'h004) begin
        mapped = 1;
        value  = BUILD_WORD;
      end else if (addr == 12'h008) begin
        mapped = 1;
        value  = PAGES;
      end else if (addr == 12'h00C) begin
        mapped = 1;
        value  = FRAME_COUNT;
      end else if (addr == 12'h010) begin
        mapped = 1;
        value  = ENTRIES;
      end else if (addr == 12'h040) begin
        mapped = 1;
        writable = 1;
        value = {26'd0, m_seg_log2, 3'd0, m_deflate};
        rule_ok = (data[5:4] != 2'd3);
      end else if (addr == 12'h044) begin
        mapped = 1;
        writable = 1;
        value = {16'd0, m_mu_blk};
      end else if (addr == 12'h048) begin
        mapped = 1;
        writable = 1;
        value = {16'd0, m_mu_huff};
      end else if (addr == 12'h04C) begin
        mapped = 1;
        writable = 1;
        value = {24'd0, m_phi};
      end else if (addr == 12'h050) begin
        mapped = 1;
        writable = 1;
        value = {16'd0, m_free_frame_low};
        rule_ok = (data[15:0] != 0) && (32'(data[15:0]) < FRAME_COUNT);
      end else if (addr == 12'h054) begin
        mapped = 1;
        writable = 1;
        value = m_scrub;
      end else if (addr == 12'h058) begin
        mapped = 1;
        writable = 1;
        value = m_host_pages;
        rule_ok = !m_init_done && !m_busy && (data != 0) && (data <= PAGES);
      end else if (addr == 12'h05C) begin
        mapped = 1;
        writable = 1;
        value = m_capacity_low;
      end else if (addr == 12'h060) begin
        mapped = 1;
        writable = 1;
        value = m_corrected_threshold;
      end else if (addr == 12'h064) begin
        mapped = 1;
        writable = 1;
        value = {20'd0, m_dram_latency};
      end else if (addr >= 12'h080 && addr < 12'h0A0) begin
        mapped = (s < SUBS);
        writable = 1;
        value = m_slab_limit[s];
        rule_ok = !m_init_done || (data >= m_slab_limit[s]);
      end else if (addr >= 12'h0A0 && addr < 12'h0C0) begin
        mapped = (s < SUBS);
        writable = 1;
        value = {23'd0, m_erased_valid[s], 4'd0, m_erased_device[s]};
        rule_ok = (data[3:0] <= 9);
      end else if (addr == 12'h100) begin
        mapped   = 1;
        writable = 1;
        rule_ok  = !m_busy && unit_csr_ready && popcount4(data[3:0]) <= 1;
        if (data[3:0] != 4'b0001 && data[3:0] != 0 && !m_init_done) rule_ok = 0;
        if (data[3:0] == 4'b1000 && 33'(m_zero_start) + 33'(m_zero_count) > 33'(m_host_pages))
          rule_ok = 0;
      end else if (addr == 12'h104) begin
        mapped = 1;
        value  = {24'd0, m_last, 3'd0, m_busy};
      end else if (addr == 12'h108) begin
        mapped = 1;
        writable = 1;
        value = m_zero_start;
      end else if (addr == 12'h10C) begin
        mapped = 1;
        writable = 1;
        value = m_zero_count;
      end else if (addr == 12'h200) begin
        mapped = 1;
        value  = {27'd0, unit_csr_idle, m_capacity_status, m_busy, m_init_done, unit_csr_ready};
      end else if (addr == 12'h204) begin
        mapped = 1;
        writable = 1;
        value = {27'd0, m_int_raw & m_int_enable};
      end else if (addr == 12'h208) begin
        mapped = 1;
        writable = 1;
        value = {27'd0, m_int_enable};
      end else if (addr == 12'h20C) begin
        mapped = 1;
        value  = {27'd0, m_int_raw};
      end else if (addr >= 12'h300 && addr < 12'h3C0) begin
        m = (int'(addr) - 'h300) / 'h20;
        word = ((int'(addr) - 'h300) % 'h20) / 4;
        mapped = (word < 5);
        case (word)
          0: value = m_pages[m];
          1: value = m_bytes[m][31:0];
          2: value = {16'd0, m_bytes_high[m]};
          3: value = m_reads[m][31:0];
          4: value = {16'd0, m_reads_high[m]};
          default: value = 0;
        endcase
      end else if (addr >= 12'h400 && addr <= 12'h420) begin
        mapped = 1;
        writable = 1;
        value = m_err[(int'(addr)-'h400)/4];
      end else if (addr >= 12'h480 && addr < 12'h4A0) begin
        mapped = 1;
        k = (int'(addr) - 'h480) / 8;
        if (addr[2] == 0) begin
          value = {
            m_log[k].valid,
            3'd0,
            m_log[k].kind,
            1'b0,
            m_log[k].sub,
            m_log[k].device,
            4'd0,
            m_log[k].source,
            6'd0,
            m_log[k].segment
          };
        end else begin
          value = m_log[k].stripe;
        end
      end else if (addr == 12'h4A0) begin
        mapped   = 1;
        writable = 1;
      end else if (addr >= 12'h500 && addr < 12'h520) begin
        mapped = (s < SUBS);
        value  = alloc_csr_free_stripes[s];
      end else if (addr == 12'h520) begin
        mapped = 1;
        value  = {16'd0, pbuf_csr_free_frames};
      end else if (addr == 12'h524) begin
        mapped = 1;
        value  = model_slab_base();
      end
    end
    refused = !mapped || (write && (!writable || !rule_ok || strb != 4'hF));
    if (refused || write || addr == 12'h100 || addr == 12'h4A0) value = 0;
  endfunction

  // ---------------------------------------------------------------------
  // Stimulus signals of the unit side and the APB phase marker
  // ---------------------------------------------------------------------
  bit access_first;
  bit expect_refused;
  bit [31:0] expect_value;
  int unsigned event_percent;
  int unsigned cmd_ready_percent;

  // Model update at each clock edge from the values before it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      bit refused;
      bit [31:0] value;
      bit commit;
      bit [8:0] clear;
      bit [4:0] w1c;
      bit [4:0] events;
      bit log_clear;
      bit cmd_start;
      bit [3:0] cmd_bits;
      bit capacity_next;
      bit corrected_next;
      bit [31:0] err_before_corrected;
      bit [31:0] capacity_low_before;
      bit [31:0] threshold_before;
      bit init_event;
      bit [47:0] bytes_before[6];
      bit [47:0] reads_before[6];

      clear = 0;
      w1c = 0;
      events = 0;
      log_clear = 0;
      cmd_start = 0;
      cmd_bits = apb_pwdata[3:0];
      err_before_corrected = m_err[1];
      capacity_low_before = m_capacity_low;
      threshold_before = m_corrected_threshold;
      for (int m = 0; m < 6; m++) begin
        bytes_before[m] = m_bytes[m];
        reads_before[m] = m_reads[m];
      end
      commit = 0;

      if (access_first) begin
        model_access(apb_pwrite, apb_paddr, apb_pwdata, apb_pstrb, refused, value);
        expect_refused = refused;
        expect_value = value;
        commit = apb_pwrite && !refused;
        if (!apb_pwrite && !refused && apb_paddr >= 12'h300 && apb_paddr < 12'h3C0) begin
          int m;
          int word;
          m = (int'(apb_paddr) - 'h300) / 'h20;
          word = ((int'(apb_paddr) - 'h300) % 'h20) / 4;
          if (word == 1) m_bytes_high[m] = bytes_before[m][47:32];
          if (word == 3) m_reads_high[m] = reads_before[m][47:32];
        end
      end

      // Register writes
      if (commit) begin
        int s;
        s = int'(apb_paddr[4:2]);
        case (apb_paddr)
          12'h040: begin
            m_deflate  = apb_pwdata[0];
            m_seg_log2 = apb_pwdata[5:4];
          end
          12'h044: m_mu_blk = apb_pwdata[15:0];
          12'h048: m_mu_huff = apb_pwdata[15:0];
          12'h04C: m_phi = apb_pwdata[7:0];
          12'h050: m_free_frame_low = apb_pwdata[15:0];
          12'h054: m_scrub = apb_pwdata;
          12'h058: m_host_pages = apb_pwdata;
          12'h05C: m_capacity_low = apb_pwdata;
          12'h060: m_corrected_threshold = apb_pwdata;
          12'h064: m_dram_latency = apb_pwdata[11:0];
          12'h100: begin
            if (cmd_bits != 0) begin
              cmd_start = 1;
            end
          end
          12'h108: m_zero_start = apb_pwdata;
          12'h10C: m_zero_count = apb_pwdata;
          12'h204: w1c = apb_pwdata[4:0];
          12'h208: m_int_enable = apb_pwdata[4:0];
          12'h4A0: log_clear = apb_pwdata[0];
          default: begin
            if (apb_paddr >= 12'h080 && apb_paddr < 12'h0A0) m_slab_limit[s] = apb_pwdata;
            if (apb_paddr >= 12'h0A0 && apb_paddr < 12'h0C0) begin
              m_erased_device[s] = apb_pwdata[3:0];
              m_erased_valid[s]  = apb_pwdata[8];
            end
            if (apb_paddr >= 12'h400 && apb_paddr <= 12'h420) clear[(int'(apb_paddr)-'h400)/4] = 1;
          end
        endcase
      end

      // Error counters saturate, and a clearing write keeps the same cycle's increment
      for (int i = 0; i < 9; i++) begin
        bit [3:0] incr;
        longint unsigned sum;
        case (i)
          0: incr = unit_csr_strobe.err.crc;
          1: incr = unit_csr_strobe.err.corrected;
          2: incr = unit_csr_strobe.err.uncorrectable;
          3: incr = unit_csr_strobe.err.poisoned;
          4: incr = unit_csr_strobe.err.ecc_fetch;
          5: incr = unit_csr_strobe.err.retry;
          6: incr = unit_csr_strobe.err.inline_corrected;
          7: incr = unit_csr_strobe.err.inline_uncorrectable;
          default: incr = unit_csr_strobe.err.format;
        endcase
        sum = longint'(m_err[i]) + longint'(incr);
        if (clear[i]) m_err[i] = 32'(incr);
        else m_err[i] = (sum > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : 32'(sum);
      end

      // Statistics lag their strobe by two cycles, and init completion resets them
      init_event = cmd_csr_done && m_last == 4'b0001;
      if (init_event) begin
        for (int m = 0; m < 6; m++) begin
          m_pages[m] = 0;
          m_bytes[m] = 0;
          m_reads[m] = 0;
          m_bytes_high[m] = 0;
          m_reads_high[m] = 0;
        end
        m_pages[0] = m_host_pages;
      end else if (m_stat_pipe_valid[1]) begin
        if (m_stat_pipe[1].entry_valid) begin
          if (int'(m_stat_pipe[1].new_mode) < 6) begin
            m_pages[m_stat_pipe[1].new_mode] += 1;
            m_bytes[m_stat_pipe[1].new_mode] += 48'(m_stat_pipe[1].new_bytes);
          end
          if (int'(m_stat_pipe[1].old_mode) < 6) begin
            m_pages[m_stat_pipe[1].old_mode] -= 1;
            m_bytes[m_stat_pipe[1].old_mode] -= 48'(m_stat_pipe[1].old_bytes);
          end
        end
        if (m_stat_pipe[1].read_valid && int'(m_stat_pipe[1].read_mode) < 6) begin
          m_reads[m_stat_pipe[1].read_mode] += 1;
        end
      end
      m_stat_pipe[1] = m_stat_pipe[0];
      m_stat_pipe_valid[1] = m_stat_pipe_valid[0];
      m_stat_pipe[0] = unit_csr_strobe.stat;
      m_stat_pipe_valid[0] = unit_csr_strobe.stat.entry_valid || unit_csr_strobe.stat.read_valid;

      // Error log
      if (log_clear) begin
        for (int k = 0; k < 4; k++) m_log[k] = '{default: 0};
      end
      if (unit_csr_strobe.log.valid) begin
        for (int k = 3; k > 0; k--) m_log[k] = m_log[k-1];
        m_log[0].valid = 1;
        m_log[0].segment = unit_csr_strobe.log.segment;
        m_log[0].source = unit_csr_strobe.log.source;
        m_log[0].device = unit_csr_strobe.log.device;
        m_log[0].sub = unit_csr_strobe.log.sub;
        m_log[0].kind = unit_csr_strobe.log.kind;
        m_log[0].stripe = unit_csr_strobe.log.stripe;
      end

      // Status levels, registered one cycle after their inputs
      capacity_next = 0;
      for (int s = 0; s < SUBS; s++) begin
        if (capacity_low_before != 0 && alloc_csr_free_stripes[s] < capacity_low_before)
          capacity_next = 1;
      end
      corrected_next = (threshold_before != 0) && (err_before_corrected >= threshold_before);

      // Interrupt events
      events[0] = init_event;
      events[1] = cmd_csr_done && m_last != 4'b0001;
      events[2] = unit_csr_strobe.evict_withdrawn || (capacity_next && !m_capacity_status);
      events[3] = (unit_csr_strobe.err.uncorrectable != 0) ||
          (unit_csr_strobe.err.inline_uncorrectable != 0) || (unit_csr_strobe.err.format != 0);
      events[4] = corrected_next && !m_corrected_reached;
      m_int_raw = (m_int_raw & ~w1c) | events;
      m_capacity_status = capacity_next;
      m_corrected_reached = corrected_next;

      // Commands
      if (cmd_csr_done) m_busy = 0;
      if (init_event) m_init_done = 1;
      if (m_cmd_valid && cmd_csr_ready) m_cmd_valid = 0;
      if (cmd_start) begin
        m_busy = 1;
        m_last = cmd_bits;
        m_cmd_valid = 1;
        m_cmd_kind = cmd_bits;
        m_cmd_start = m_zero_start;
        m_cmd_count = m_zero_count;
      end
    end
  end

  // Outputs against the model every cycle
  bit reset_seen;
  always @(negedge clk) begin
    if (rst_n) begin
      if (irq !== ((m_int_raw & m_int_enable) != 0))
        fail($sformatf("irq differs from the model: raw %b enable %b", m_int_raw, m_int_enable));
      if (csr_cmd_valid !== m_cmd_valid) fail("command valid differs from the model");
      if (m_cmd_valid && (csr_cmd.kind !== csr_cmd_e'(m_cmd_kind) ||
                          csr_cmd.zero_start !== m_cmd_start || csr_cmd.zero_count !== m_cmd_count))
        fail("command payload differs from the model");
      if (csr_host_init_busy !== (m_busy && m_last == 4'b0001)) fail("init busy differs");
      if (csr_unit_init_done !== m_init_done) fail("init done differs");
      if (csr_unit_cfg.deflate_enable !== m_deflate || csr_unit_cfg.seg_log2 !== m_seg_log2 ||
          csr_unit_cfg.mu_blk !== m_mu_blk || csr_unit_cfg.mu_huff !== m_mu_huff ||
          csr_unit_cfg.phi !== m_phi || csr_unit_cfg.free_frame_low !== m_free_frame_low ||
          csr_unit_cfg.scrub_interval !== m_scrub || csr_unit_cfg.host_pages !== m_host_pages ||
          csr_unit_cfg.capacity_low !== m_capacity_low)
        fail("settings output differs from the model");
      if (csr_unit_cfg.open_pages !== (m_init_done ? m_host_pages : 0))
        fail("open capacity differs from the model");
      for (int s = 0; s < 8; s++) begin
        bit [31:0] limit;
        bit [3:0] device;
        bit valid;
        limit  = (s < SUBS) ? m_slab_limit[s] : 0;
        device = (s < SUBS) ? m_erased_device[s] : 0;
        valid  = (s < SUBS) ? m_erased_valid[s] : 0;
        if (csr_unit_cfg.slab_limit[s] !== limit || csr_unit_cfg.erased_device[s].device !== device ||
            csr_unit_cfg.erased_device[s].valid !== valid)
          fail($sformatf(
               "subchannel %0d settings differ from the model: %h %h %h vs %h %h %h",
               s,
               csr_unit_cfg.slab_limit[s],
               csr_unit_cfg.erased_device[s].device,
               csr_unit_cfg.erased_device[s].valid,
               limit,
               device,
               valid
               ));
      end
    end else if (reset_seen) begin
      if (apb_pready !== 1'b0 || irq !== 1'b0) fail("PREADY or irq high in reset");
    end
    reset_seen = !rst_n;
  end

  // ---------------------------------------------------------------------
  // APB driver
  // ---------------------------------------------------------------------
  int unsigned accesses;
  int unsigned refusals;
  int unsigned max_wait_states;

  task automatic apb_access(input bit write, input bit [11:0] addr, input bit [31:0] data,
                            input bit [3:0] strb, output bit [31:0] rdata, output bit slverr);
    int unsigned waits;
    repeat ($urandom_range(2)) @(negedge clk);
    apb_psel = 1;
    apb_penable = 0;
    apb_pwrite = write;
    apb_paddr = addr;
    apb_pwdata = write ? data : $urandom;
    apb_pstrb = write ? strb : 4'h0;
    apb_pprot = 3'($urandom);
    @(negedge clk);
    apb_penable = 1;
    access_first = 1;
    waits = 0;
    while (!apb_pready) begin
      waits++;
      if (waits > MAX_WAIT_STATES) begin
        fail($sformatf("access to %03h took more than %0d wait states", addr, MAX_WAIT_STATES));
        break;
      end
      @(negedge clk);
      access_first = 0;
    end
    if (waits > max_wait_states) max_wait_states = waits;
    rdata  = apb_prdata;
    slverr = apb_pslverr;
    @(negedge clk);
    apb_psel = 0;
    apb_penable = 0;
    accesses++;
    if (slverr) refusals++;
    if (slverr !== expect_refused)
      fail($sformatf(
           "%s %03h data %08h strb %h: PSLVERR %0d, expected %0d",
           write ? "write" : "read",
           addr,
           data,
           strb,
           slverr,
           expect_refused
           ));
    if (!write && rdata !== expect_value)
      fail($sformatf("read %03h: %08h, expected %08h", addr, rdata, expect_value));
  endtask

  task automatic apb_read(input bit [11:0] addr, output bit [31:0] rdata);
    bit slverr;
    apb_access(0, addr, 0, 0, rdata, slverr);
  endtask

  task automatic apb_write(input bit [11:0] addr, input bit [31:0] data);
    bit [31:0] rdata;
    bit slverr;
    apb_access(1, addr, data, 4'hF, rdata, slverr);
  endtask

  // ---------------------------------------------------------------------
  // Unit-side stimulus
  // ---------------------------------------------------------------------
  bit auto_done;
  int unsigned done_delay;
  int unsigned commands_done;

  // Command partner with random ready and completion delay
  always @(negedge clk) begin
    if (!rst_n) begin
      cmd_csr_ready <= 0;
      cmd_csr_done <= 0;
      done_delay <= 0;
    end else begin
      cmd_csr_done  <= 0;
      cmd_csr_ready <= ($urandom_range(99) < cmd_ready_percent);
      if (m_busy && !m_cmd_valid && auto_done) begin
        if (done_delay == 0) begin
          done_delay <= 1 + $urandom_range(40);
        end else if (done_delay == 1) begin
          cmd_csr_done <= 1;
          commands_done <= commands_done + 1;
          done_delay <= 0;
        end else begin
          done_delay <= done_delay - 1;
        end
      end
    end
  end

  function automatic csr_incr_t random_incr();
    int unsigned pick = $urandom_range(99);
    if (pick < 70) return 0;
    if (pick < 95) return 1;
    return 4'($urandom);
  endfunction

  // Strobes from the units
  always @(negedge clk) begin
    if (!rst_n || event_percent == 0) begin
      unit_csr_strobe <= '0;
    end else begin
      csr_strobe_t strobe;
      strobe = '0;
      if ($urandom_range(99) < event_percent) begin
        strobe.err.crc = random_incr();
        strobe.err.corrected = random_incr();
        strobe.err.uncorrectable = ($urandom_range(9) == 0) ? random_incr() : 0;
        strobe.err.poisoned = random_incr();
        strobe.err.ecc_fetch = random_incr();
        strobe.err.retry = random_incr();
        strobe.err.inline_corrected = random_incr();
        strobe.err.inline_uncorrectable = ($urandom_range(19) == 0) ? random_incr() : 0;
        strobe.err.format = ($urandom_range(19) == 0) ? random_incr() : 0;
      end
      if ($urandom_range(99) < event_percent) begin
        strobe.stat.entry_valid = 1;
        strobe.stat.old_mode = rga_mode_e'($urandom_range(5));
        strobe.stat.new_mode = rga_mode_e'($urandom_range(5));
        strobe.stat.old_bytes = entry_bytes_t'($urandom);
        strobe.stat.new_bytes = entry_bytes_t'($urandom);
      end
      if ($urandom_range(99) < event_percent) begin
        strobe.stat.read_valid = 1;
        strobe.stat.read_mode  = rga_mode_e'($urandom_range(5));
      end
      if ($urandom_range(99) < event_percent / 2) begin
        strobe.log.valid = 1;
        strobe.log.segment = 2'($urandom);
        strobe.log.source = job_kind_e'($urandom_range(10));
        strobe.log.device = 4'($urandom);
        strobe.log.sub = 3'($urandom);
        strobe.log.kind = 4'($urandom_range(1, 6));
        strobe.log.stripe = $urandom;
      end
      strobe.evict_withdrawn = ($urandom_range(199) < event_percent);
      unit_csr_strobe <= strobe;
    end
  end

  // Live status inputs
  int unsigned status_percent;
  always @(negedge clk) begin
    if ($urandom_range(99) < status_percent) begin
      unit_csr_idle <= 1'($urandom);
      pbuf_csr_free_frames <= 16'($urandom);
      for (int s = 0; s < MAX_SUBCHANNELS; s++) begin
        alloc_csr_free_stripes[s] <= $urandom_range(0, 3000);
      end
    end
  end

  // ---------------------------------------------------------------------
  // Test phases
  // ---------------------------------------------------------------------
  bit [11:0] mapped_addrs[$];

  task automatic collect_mapped();
    bit refused;
    bit [31:0] value;
    mapped_addrs.delete();
    for (int a = 0; a < 4096; a += 4) begin
      model_access(0, 12'(a), 0, 0, refused, value);
      if (!refused) mapped_addrs.push_back(12'(a));
    end
  endtask

  task automatic sweep_reads();
    bit [31:0] rdata;
    for (int a = 0; a < 4096; a += 4) apb_read(12'(a), rdata);
  endtask

  function automatic bit [31:0] random_write_value(input bit [11:0] addr);
    int unsigned pick = $urandom_range(99);
    if (addr == 12'h050) return (pick < 70) ? $urandom_range(0, FRAME_COUNT + 2) : $urandom;
    if (addr == 12'h058) return (pick < 70) ? $urandom_range(0, PAGES + 2) : $urandom;
    if (addr == 12'h040) return $urandom & 32'h0000_00ff;
    if (addr >= 12'h0A0 && addr < 12'h0C0) return $urandom & 32'h0000_010f;
    if (addr == 12'h100) return 0;
    if (addr == 12'h05C) return (pick < 50) ? $urandom_range(0, 3000) : 0;
    if (addr == 12'h060) return (pick < 50) ? $urandom_range(0, 2000) : 0;
    if (addr == 12'h4A0) return $urandom_range(1);
    if (addr >= 12'h080 && addr < 12'h0A0) return $urandom_range(0, 1 << 24);
    return $urandom;
  endfunction

  task automatic random_accesses(input int unsigned count);
    bit [31:0] rdata;
    bit slverr;
    bit [11:0] addr;
    bit [3:0] strb;
    repeat (count) begin
      int unsigned pick = $urandom_range(99);
      if (pick < 5) addr = 12'($urandom) & 12'hFFF;
      else addr = mapped_addrs[$urandom_range(mapped_addrs.size()-1)];
      strb = ($urandom_range(9) == 0) ? 4'($urandom) : 4'hF;
      if ($urandom_range(1)) apb_access(1, addr, random_write_value(addr), strb, rdata, slverr);
      else apb_access(0, addr, 0, 0, rdata, slverr);
    end
  endtask

  task automatic wait_idle_command();
    int unsigned guard = 0;
    while (m_busy && guard < 2000) begin
      @(negedge clk);
      guard++;
    end
    if (m_busy) fail("command never completed");
  endtask

  task automatic command_phase();
    bit [31:0] rdata;
    bit slverr;
    // Refused before STATUS.READY
    unit_csr_ready = 0;
    apb_access(1, 12'h100, 32'h1, 4'hF, rdata, slverr);
    unit_csr_ready = 1;
    // Flush, invalidate and zero-range before the first init
    apb_access(1, 12'h100, 32'h2, 4'hF, rdata, slverr);
    apb_access(1, 12'h100, 32'h4, 4'hF, rdata, slverr);
    apb_access(1, 12'h100, 32'h8, 4'hF, rdata, slverr);
    // More than one bit, and zero
    apb_access(1, 12'h100, 32'h3, 4'hF, rdata, slverr);
    apb_access(1, 12'h100, 32'h0, 4'hF, rdata, slverr);
    // Capacity before init
    apb_write(12'h058, PAGES - 17);
    apb_access(1, 12'h058, PAGES + 1, 4'hF, rdata, slverr);
    apb_access(1, 12'h058, 0, 4'hF, rdata, slverr);
    apb_write(12'h080, 32'd5000);
    // Init, with writes refused while busy
    auto_done = 0;
    apb_write(12'h100, 32'h1);
    apb_access(1, 12'h100, 32'h2, 4'hF, rdata, slverr);
    apb_access(1, 12'h058, 32'd100, 4'hF, rdata, slverr);
    apb_read(12'h104, rdata);
    apb_read(12'h200, rdata);
    auto_done = 1;
    wait_idle_command();
    for (int m = 0; m < 6; m++) apb_read(12'(12'h300 + 12'(m * 32)), rdata);
    // After init: capacity fixed, slab limits only rise
    apb_access(1, 12'h058, 32'd100, 4'hF, rdata, slverr);
    apb_access(1, 12'h080, 32'd4000, 4'hF, rdata, slverr);
    apb_write(12'h080, 32'd6000);
    // Zero-range bounds
    apb_write(12'h108, m_host_pages - 10);
    apb_write(12'h10C, 32'd11);
    apb_access(1, 12'h100, 32'h8, 4'hF, rdata, slverr);
    apb_write(12'h10C, 32'd10);
    apb_write(12'h100, 32'h8);
    wait_idle_command();
    apb_write(12'h108, 32'hFFFF_FFF0);
    apb_write(12'h10C, 32'h20);
    apb_access(1, 12'h100, 32'h8, 4'hF, rdata, slverr);
    apb_write(12'h100, 32'h2);
    wait_idle_command();
    apb_write(12'h100, 32'h4);
    wait_idle_command();
    // A second init keeps INIT_DONE
    apb_write(12'h100, 32'h1);
    wait_idle_command();
    apb_read(12'h200, rdata);
    apb_read(12'h20C, rdata);
  endtask

  task automatic preload_counters();
    // Bring two counters near saturation in the design and the model together
    @(negedge clk);
    dut.counters.count_q[0] = 32'hFFFF_FFF0;
    dut.counters.count_q[4] = 32'hFFFF_FFFE;
    m_err[0] = 32'hFFFF_FFF0;
    m_err[4] = 32'hFFFF_FFFE;
  endtask

  task automatic interrupt_phase();
    bit [31:0] rdata;
    apb_write(12'h208, 32'h1F);
    apb_write(12'h060, 32'd200);
    apb_write(12'h05C, 32'd1500);
    event_percent = 30;
    repeat (300) @(negedge clk);
    apb_read(12'h204, rdata);
    apb_write(12'h204, rdata);
    repeat (20) begin
      apb_read(12'h20C, rdata);
      apb_write(12'h204, 32'($urandom));
      apb_write(12'h208, 32'($urandom));
      apb_write(12'h400 + 12'h4, 32'd0);
    end
    event_percent = 0;
    repeat (4) @(negedge clk);
    apb_read(12'h20C, rdata);
    apb_write(12'h204, rdata);
    apb_write(12'h060, 32'd0);
    apb_write(12'h05C, 32'd0);
    repeat (4) @(negedge clk);
    apb_read(12'h20C, rdata);
    apb_write(12'h204, 32'h1F);
  endtask

  task automatic counter_phase();
    bit [31:0] rdata;
    event_percent = 60;
    repeat (500) @(negedge clk);
    preload_counters();
    repeat (100) @(negedge clk);
    for (int i = 0; i < 9; i++) apb_read(12'(12'h400 + 12'(4 * i)), rdata);
    // Clears with increments in flight
    repeat (40) begin
      int i = $urandom_range(8);
      apb_write(12'(12'h400 + 12'(4 * i)), $urandom);
      apb_read(12'(12'h400 + 12'(4 * i)), rdata);
    end
    // Statistics, low word first
    repeat (40) begin
      int m = $urandom_range(5);
      apb_read(12'(12'h300 + 12'(32 * m) + 12'h4), rdata);
      apb_read(12'(12'h300 + 12'(32 * m) + 12'h8), rdata);
      apb_read(12'(12'h300 + 12'(32 * m) + 12'hC), rdata);
      apb_read(12'(12'h300 + 12'(32 * m) + 12'h10), rdata);
      apb_read(12'(12'h300 + 12'(32 * m)), rdata);
    end
    // Log
    repeat (20) begin
      apb_read(12'(12'h480 + 12'(8 * $urandom_range(3))), rdata);
      apb_read(12'(12'h484 + 12'(8 * $urandom_range(3))), rdata);
      if ($urandom_range(3) == 0) apb_write(12'h4A0, 32'($urandom_range(1)));
    end
    event_percent = 0;
  endtask

  task automatic do_reset(input int unsigned cycles_low);
    @(negedge clk);
    rst_n = 0;
    apb_psel = 0;
    apb_penable = 0;
    access_first = 0;
    repeat (cycles_low) @(negedge clk);
    rst_n = 1;
  endtask

  task automatic reset_in_access();
    bit [31:0] rdata;
    bit slverr;
    // Stop in the access phase of a write, reset, then access in the first cycle
    @(negedge clk);
    apb_psel = 1;
    apb_penable = 0;
    apb_pwrite = 1;
    apb_paddr = 12'h044;
    apb_pwdata = 32'h1234;
    apb_pstrb = 4'hF;
    @(negedge clk);
    apb_penable = 1;
    rst_n = 0;
    @(negedge clk);
    apb_psel = 0;
    apb_penable = 0;
    @(negedge clk);
    rst_n = 1;
    // Setup phase in the first cycle after reset
    apb_psel = 1;
    apb_penable = 0;
    apb_pwrite = 0;
    apb_paddr = 12'h044;
    apb_pstrb = 0;
    @(negedge clk);
    apb_penable  = 1;
    access_first = 1;
    @(negedge clk);
    access_first = 0;
    while (!apb_pready) @(negedge clk);
    if (apb_prdata !== 32'h0140 || apb_pslverr)
      fail("first read after reset is not the reset value of MU_BLK");
    @(negedge clk);
    apb_psel = 0;
    apb_penable = 0;
  endtask

  int unsigned seed;

  initial begin
    seed = 32'hC5A0_0001;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    errors = 0;
    cycles = 0;
    accesses = 0;
    refusals = 0;
    max_wait_states = 0;
    commands_done = 0;
    auto_done = 1;
    event_percent = 0;
    status_percent = 0;
    cmd_ready_percent = 50;
    access_first = 0;
    rst_n = 0;
    apb_psel = 0;
    apb_penable = 0;
    apb_pwrite = 0;
    apb_paddr = 0;
    apb_pwdata = 0;
    apb_pstrb = 0;
    apb_pprot = 0;
    unit_csr_ready = 0;
    unit_csr_idle = 0;
    pbuf_csr_free_frames = 0;
    alloc_csr_free_stripes = '0;
    repeat (4) @(negedge clk);
    rst_n = 1;

    // Access in the first cycle after reset, then every address once
    apb_psel = 1;
    apb_paddr = 12'h000;
    @(negedge clk);
    apb_penable  = 1;
    access_first = 1;
    @(negedge clk);
    access_first = 0;
    while (!apb_pready) @(negedge clk);
    if (apb_prdata !== 32'h5247_0100) fail("ID in the first cycle after reset");
    @(negedge clk);
    apb_psel = 0;
    apb_penable = 0;
    collect_mapped();
    sweep_reads();
    for (int a = 0; a < 64; a++) begin
      bit [31:0] rdata;
      bit slverr;
      apb_access($urandom_range(1), 12'($urandom) | 12'h1, $urandom, 4'hF, rdata, slverr);
    end

    // Random accesses with the status inputs moving
    unit_csr_ready = 1;
    status_percent = 20;
    random_accesses(1500);
    command_phase();
    counter_phase();
    interrupt_phase();
    event_percent = 20;
    random_accesses(1500);
    event_percent = 0;
    sweep_reads();

    // Reset in mid-access and an access in the first cycle after it
    reset_in_access();
    sweep_reads();
    event_percent = 20;
    random_accesses(500);
    event_percent = 0;
    do_reset(3);
    sweep_reads();

    $display("csr %s: %0d accesses, %0d refused, %0d commands, worst wait states %0d (limit %0d)",
             BUILD_NAME, accesses, refusals, commands_done, max_wait_states, MAX_WAIT_STATES);
    if (errors == 0) begin
      $display("PASS: tb_csr %s", BUILD_NAME);
      $finish;
    end else begin
      $display("FAIL: tb_csr %s, %0d errors", BUILD_NAME, errors);
      $fatal(1);
    end
  end

endmodule
