// APB4 register block: settings, commands, status, interrupts, counters and
// the error log. Every access takes one wait state, so read data and PSLVERR
// come from flops. Writes take effect at the end of the first access cycle and
// refused writes change nothing.
module rga_csr
  import rga_pkg::*;
  import rga_csr_pkg::*;
#(
    parameter rga_cfg_t CFG = CFG_DEFAULT
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               apb_psel,
    input  logic                               apb_penable,
    input  logic                               apb_pwrite,
    input  logic         [ APB_ADDR_WIDTH-1:0] apb_paddr,
    input  logic         [ APB_DATA_WIDTH-1:0] apb_pwdata,
    input  logic         [                3:0] apb_pstrb,
    input  logic         [                2:0] apb_pprot,
    output logic                               apb_pready,
    output logic         [ APB_DATA_WIDTH-1:0] apb_prdata,
    output logic                               apb_pslverr,
    output logic                               irq,
    output csr_cfg_t                           csr_unit_cfg,
    output logic                               csr_cmd_valid,
    input  logic                               cmd_csr_ready,
    output csr_cmd_t                           csr_cmd,
    input  logic                               cmd_csr_done,
    output logic                               csr_host_init_busy,
    output logic                               csr_unit_init_done,
    input  logic                               unit_csr_ready,
    input  logic                               unit_csr_idle,
    input  stripe_addr_t [MAX_SUBCHANNELS-1:0] alloc_csr_free_stripes,
    input  logic         [               15:0] pbuf_csr_free_frames,
    input  csr_strobe_t                        unit_csr_strobe
);

  localparam int unsigned SUBCHANNELS = CFG.subchannels;
  localparam int unsigned SUB_SHIFT = $clog2(4 * SUBCHANNELS);
  localparam reg_t CAPACITY_PAGES = reg_t'(64'd1 << CFG.page_width);
  localparam reg_t FRAMES = reg_t'(CFG.frames);
  localparam reg_t FREE_FRAME_LOW_RESET = reg_t'(CFG.frames / 8);
  localparam reg_t SLAB_BASE_RESET = reg_t'((64'(CAPACITY_PAGES) + 64'(4 * SUBCHANNELS) - 64'd1) >>
                                            SUB_SHIFT);
  localparam reg_t BUILD_VALUE = {
    14'd0,
    2'(CFG.deflate_lanes),
    4'(CFG.deflate_decoders),
    4'(CFG.lz4_decoders),
    4'(CFG.compressors),
    4'(CFG.subchannels)
  };

  // Register offsets
  localparam logic [11:0] ADDR_ID = 12'h000;
  localparam logic [11:0] ADDR_BUILD = 12'h004;
  localparam logic [11:0] ADDR_CAPACITY_PAGES = 12'h008;
  localparam logic [11:0] ADDR_FRAMES = 12'h00C;
  localparam logic [11:0] ADDR_MAP_ENTRIES = 12'h010;
  localparam logic [11:0] ADDR_MODE_CTRL = 12'h040;
  localparam logic [11:0] ADDR_MU_BLK = 12'h044;
  localparam logic [11:0] ADDR_MU_HUFF = 12'h048;
  localparam logic [11:0] ADDR_PHI = 12'h04C;
  localparam logic [11:0] ADDR_FREE_FRAME_LOW = 12'h050;
  localparam logic [11:0] ADDR_SCRUB_INTERVAL = 12'h054;
  localparam logic [11:0] ADDR_HOST_PAGES = 12'h058;
  localparam logic [11:0] ADDR_CAPACITY_LOW = 12'h05C;
  localparam logic [11:0] ADDR_CORRECTED_THRESHOLD = 12'h060;
  localparam logic [11:0] ADDR_DRAM_LATENCY = 12'h064;
  localparam logic [11:0] ADDR_SLAB_LIMIT = 12'h080;
  localparam logic [11:0] ADDR_ERASED_DEVICE = 12'h0A0;
  localparam logic [11:0] ADDR_CMD = 12'h100;
  localparam logic [11:0] ADDR_CMD_STATUS = 12'h104;
  localparam logic [11:0] ADDR_ZERO_START = 12'h108;
  localparam logic [11:0] ADDR_ZERO_COUNT = 12'h10C;
  localparam logic [11:0] ADDR_STATUS = 12'h200;
  localparam logic [11:0] ADDR_INT_STATUS = 12'h204;
  localparam logic [11:0] ADDR_INT_ENABLE = 12'h208;
  localparam logic [11:0] ADDR_INT_RAW = 12'h20C;
  localparam logic [11:0] ADDR_ERR = 12'h400;
  localparam logic [11:0] ADDR_LOG_CLEAR = 12'h4A0;
  localparam logic [11:0] ADDR_FREE_FRAMES = 12'h520;
  localparam logic [11:0] ADDR_SLAB_BASE = 12'h524;

  typedef logic [INT_EVENTS-1:0] int_bits_t;

  // Register state
  logic deflate_enable_q;
  logic [SEG_LOG2_WIDTH-1:0] seg_log2_q;
  logic [15:0] mu_blk_q;
  logic [15:0] mu_huff_q;
  logic [7:0] phi_q;
  logic [15:0] free_frame_low_q;
  reg_t scrub_interval_q;
  reg_t host_pages_q;
  reg_t capacity_low_q;
  reg_t corrected_threshold_q;
  logic [DRAM_LATENCY_WIDTH-1:0] dram_latency_q;
  stripe_addr_t [MAX_SUBCHANNELS-1:0] slab_limit_q;
  erased_device_t [MAX_SUBCHANNELS-1:0] erased_device_q;
  reg_t zero_start_q;
  reg_t zero_count_q;
  int_bits_t int_enable_q;
  int_bits_t int_raw_q;
  logic busy_q;
  csr_cmd_e last_q;
  logic cmd_valid_q;
  csr_cmd_t cmd_q;
  logic init_done_q;
  logic [REG_WIDTH:0] zero_end_q;
  reg_t slab_base_q;
  logic capacity_warn_q;
  logic corrected_reached_q;
  logic pready_q;
  logic pslverr_q;
  reg_t prdata_q;

  // Access decode
  logic access;
  logic access_write;
  logic access_read;
  logic [11:0] addr;
  reg_t wdata;
  logic [2:0] sub_index;
  logic sub_in_build;
  logic mapped;
  logic refused;
  logic commit;
  reg_t read_value;
  logic write_ok;
  csr_cmd_e cmd_bits;
  logic cmd_start;

  // Per-register write strobes
  logic write_mode_ctrl;
  logic write_mu_blk;
  logic write_mu_huff;
  logic write_phi;
  logic write_free_frame_low;
  logic write_scrub_interval;
  logic write_host_pages;
  logic write_capacity_low;
  logic write_corrected_threshold;
  logic write_dram_latency;
  logic write_slab_limit;
  logic write_erased_device;
  logic write_zero_start;
  logic write_zero_count;
  logic write_int_status;
  logic write_int_enable;
  logic write_log_clear;
  logic [ERR_COUNTERS-1:0] write_err;

  // Sub-blocks
  reg_t [ERR_COUNTERS-1:0] err_count;
  reg_t stat_rdata;
  logic stat_read;
  csr_log_event_t [LOG_ENTRIES-1:0] log_entry;

  // Status and events
  logic capacity_low_next;
  logic corrected_reached_next;
  int_bits_t int_event;
  int_bits_t int_status;
  logic [MAX_SUBCHANNELS-1:0] sub_low;

  assign addr = apb_paddr;
  assign wdata = apb_pwdata;
  assign access = apb_psel && apb_penable && !pready_q;
  assign access_write = access && apb_pwrite;
  assign access_read = access && !apb_pwrite;
  assign sub_index = addr[4:2];
  assign sub_in_build = (32'(sub_index) < SUBCHANNELS);
  assign cmd_bits = csr_cmd_e'(wdata[CMD_BITS-1:0]);
  assign int_status = int_raw_q & int_enable_q;

  // Address decode, read value and write rules
  always_comb begin
    mapped = 1'b0;
    write_ok = 1'b0;
    read_value = '0;
    stat_read = 1'b0;

    if (addr[1:0] == 2'b00) begin
      unique casez (addr)
        ADDR_ID: begin
          mapped = 1'b1;
          read_value = {ID_MAGIC, ID_VERSION};
        end
        ADDR_BUILD: begin
          mapped = 1'b1;
          read_value = BUILD_VALUE;
        end
        ADDR_CAPACITY_PAGES: begin
          mapped = 1'b1;
          read_value = CAPACITY_PAGES;
        end
        ADDR_FRAMES: begin
          mapped = 1'b1;
          read_value = FRAMES;
        end
        ADDR_MAP_ENTRIES: begin
          mapped = 1'b1;
          read_value = reg_t'(CFG.map_entries);
        end
        ADDR_MODE_CTRL: begin
          mapped = 1'b1;
          read_value = {26'd0, seg_log2_q, 3'd0, deflate_enable_q};
          write_ok = (wdata[5:4] != SEG_LOG2_RESERVED);
        end
        ADDR_MU_BLK: begin
          mapped = 1'b1;
          read_value = {16'd0, mu_blk_q};
          write_ok = 1'b1;
        end
        ADDR_MU_HUFF: begin
          mapped = 1'b1;
          read_value = {16'd0, mu_huff_q};
          write_ok = 1'b1;
        end
        ADDR_PHI: begin
          mapped = 1'b1;
          read_value = {24'd0, phi_q};
          write_ok = 1'b1;
        end
        ADDR_FREE_FRAME_LOW: begin
          mapped = 1'b1;
          read_value = {16'd0, free_frame_low_q};
          write_ok = (wdata[15:0] != '0) && ({16'd0, wdata[15:0]} < FRAMES);
        end
        ADDR_SCRUB_INTERVAL: begin
          mapped = 1'b1;
          read_value = scrub_interval_q;
          write_ok = 1'b1;
        end
        ADDR_HOST_PAGES: begin
          mapped = 1'b1;
          read_value = host_pages_q;
          write_ok = !init_done_q && !busy_q && (wdata != '0) && (wdata <= CAPACITY_PAGES);
        end
        ADDR_CAPACITY_LOW: begin
          mapped = 1'b1;
          read_value = capacity_low_q;
          write_ok = 1'b1;
        end
        ADDR_CORRECTED_THRESHOLD: begin
          mapped = 1'b1;
          read_value = corrected_threshold_q;
          write_ok = 1'b1;
        end
        ADDR_DRAM_LATENCY: begin
          mapped = 1'b1;
          read_value = reg_t'(dram_latency_q);
          write_ok = 1'b1;
        end
        // SLAB_LIMIT[s]
        12'b0000_100?_??00: begin
          mapped = sub_in_build;
          read_value = slab_limit_q[sub_index];
          write_ok = !init_done_q || (wdata >= slab_limit_q[sub_index]);
        end
        // ERASED_DEVICE[s]
        12'b0000_101?_??00: begin
          mapped = sub_in_build;
          read_value = {
            23'd0, erased_device_q[sub_index].valid, 4'd0, erased_device_q[sub_index].device
          };
          write_ok = (wdata[3:0] <= DEVICE_LAST);
        end
        ADDR_CMD: begin
          mapped = 1'b1;
          write_ok = !busy_q && unit_csr_ready && (
              (cmd_bits == CMD_NONE) || (cmd_bits == CMD_INIT) ||
              (init_done_q && ((cmd_bits == CMD_FLUSH) || (cmd_bits == CMD_INVALIDATE))) ||
              (init_done_q && (cmd_bits == CMD_ZERO_RANGE) && (zero_end_q <= {1'b0, host_pages_q})));
        end
        ADDR_CMD_STATUS: begin
          mapped = 1'b1;
          read_value = {24'd0, last_q, 3'd0, busy_q};
        end
        ADDR_ZERO_START: begin
          mapped = 1'b1;
          read_value = zero_start_q;
          write_ok = 1'b1;
        end
        ADDR_ZERO_COUNT: begin
          mapped = 1'b1;
          read_value = zero_count_q;
          write_ok = 1'b1;
        end
        ADDR_STATUS: begin
          mapped = 1'b1;
          read_value = {27'd0, unit_csr_idle, capacity_warn_q, busy_q, init_done_q, unit_csr_ready};
        end
        ADDR_INT_STATUS: begin
          mapped = 1'b1;
          read_value = reg_t'(int_status);
          write_ok = 1'b1;
        end
        ADDR_INT_ENABLE: begin
          mapped = 1'b1;
          read_value = reg_t'(int_enable_q);
          write_ok = 1'b1;
        end
        ADDR_INT_RAW: begin
          mapped = 1'b1;
          read_value = reg_t'(int_raw_q);
        end
        // STAT_*[m]
        12'b0011_????_??00: begin
          mapped = (addr[7:5] < 3'(MODES)) && (addr[4:2] < 3'd5);
          read_value = stat_rdata;
          stat_read = mapped;
        end
        // ERR_*
        12'b0100_00??_??00: begin
          mapped = (addr[5:2] < 4'(ERR_COUNTERS));
          read_value = err_count[addr[5:2]];
          write_ok = 1'b1;
        end
        // LOG_INFO[k]
        12'b0100_100?_?000: begin
          mapped = 1'b1;
          read_value = {
            log_entry[addr[4:3]].valid,
            3'd0,
            log_entry[addr[4:3]].kind,
            1'b0,
            log_entry[addr[4:3]].sub,
            log_entry[addr[4:3]].device,
            4'd0,
            log_entry[addr[4:3]].source,
            6'd0,
            log_entry[addr[4:3]].segment
          };
        end
        // LOG_STRIPE[k]
        12'b0100_100?_?100: begin
          mapped = 1'b1;
          read_value = log_entry[addr[4:3]].stripe;
        end
        ADDR_LOG_CLEAR: begin
          mapped   = 1'b1;
          write_ok = 1'b1;
        end
        // FREE_STRIPES[s]
        12'b0101_000?_??00: begin
          mapped = sub_in_build;
          read_value = alloc_csr_free_stripes[sub_index];
        end
        ADDR_FREE_FRAMES: begin
          mapped = 1'b1;
          read_value = {16'd0, pbuf_csr_free_frames};
        end
        ADDR_SLAB_BASE: begin
          mapped = 1'b1;
          read_value = slab_base_q;
        end
        default: begin
          mapped = 1'b0;
        end
      endcase
    end
  end

  assign refused = !mapped || (apb_pwrite && (!write_ok || (apb_pstrb != 4'hF)));

  // Write strobes of accepted writes
  assign commit = access_write && !refused;
  assign write_mode_ctrl = commit && (addr == ADDR_MODE_CTRL);
  assign write_mu_blk = commit && (addr == ADDR_MU_BLK);
  assign write_mu_huff = commit && (addr == ADDR_MU_HUFF);
  assign write_phi = commit && (addr == ADDR_PHI);
  assign write_free_frame_low = commit && (addr == ADDR_FREE_FRAME_LOW);
  assign write_scrub_interval = commit && (addr == ADDR_SCRUB_INTERVAL);
  assign write_host_pages = commit && (addr == ADDR_HOST_PAGES);
  assign write_capacity_low = commit && (addr == ADDR_CAPACITY_LOW);
  assign write_corrected_threshold = commit && (addr == ADDR_CORRECTED_THRESHOLD);
  assign write_dram_latency = commit && (addr == ADDR_DRAM_LATENCY);
  assign write_slab_limit = commit && (addr[11:5] == ADDR_SLAB_LIMIT[11:5]);
  assign write_erased_device = commit && (addr[11:5] == ADDR_ERASED_DEVICE[11:5]);
  assign write_zero_start = commit && (addr == ADDR_ZERO_START);
  assign write_zero_count = commit && (addr == ADDR_ZERO_COUNT);
  assign write_int_status = commit && (addr == ADDR_INT_STATUS);
  assign write_int_enable = commit && (addr == ADDR_INT_ENABLE);
  assign write_log_clear = commit && (addr == ADDR_LOG_CLEAR) && wdata[0];
  assign cmd_start = commit && (addr == ADDR_CMD) && (cmd_bits != CMD_NONE);

  for (genvar i = 0; i < ERR_COUNTERS; i++) begin : g_err_clear
    assign write_err[i] = commit && (addr[11:6] == ADDR_ERR[11:6]) && (addr[5:2] == 4'(i));
  end

  // APB response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready_q <= 1'b0;
    end else begin
      pready_q <= access;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
    end else if (access) begin
      pslverr_q <= refused;
      prdata_q  <= (refused || apb_pwrite) ? '0 : read_value;
    end
  end

  assign apb_pready  = pready_q;
  assign apb_pslverr = pready_q && pslverr_q;
  assign apb_prdata  = pready_q ? prdata_q : '0;

  // Mode and threshold settings
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deflate_enable_q <= 1'b0;
      seg_log2_q <= SEG_LOG2_RESET;
    end else if (write_mode_ctrl) begin
      deflate_enable_q <= wdata[0];
      seg_log2_q <= wdata[5:4];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mu_blk_q <= MU_BLK_RESET;
    end else if (write_mu_blk) begin
      mu_blk_q <= wdata[15:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mu_huff_q <= MU_HUFF_RESET;
    end else if (write_mu_huff) begin
      mu_huff_q <= wdata[15:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phi_q <= PHI_RESET;
    end else if (write_phi) begin
      phi_q <= wdata[7:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_frame_low_q <= FREE_FRAME_LOW_RESET[15:0];
    end else if (write_free_frame_low) begin
      free_frame_low_q <= wdata[15:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_interval_q <= '0;
    end else if (write_scrub_interval) begin
      scrub_interval_q <= wdata;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_pages_q <= CAPACITY_PAGES;
    end else if (write_host_pages) begin
      host_pages_q <= wdata;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capacity_low_q <= '0;
    end else if (write_capacity_low) begin
      capacity_low_q <= wdata;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corrected_threshold_q <= '0;
    end else if (write_corrected_threshold) begin
      corrected_threshold_q <= wdata;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dram_latency_q <= DRAM_LATENCY_RESET;
    end else if (write_dram_latency) begin
      dram_latency_q <= wdata[DRAM_LATENCY_WIDTH-1:0];
    end
  end

  // Per-subchannel settings
  for (genvar s = 0; s < MAX_SUBCHANNELS; s++) begin : g_sub
    logic write_limit;
    logic write_erased;

    assign write_limit  = write_slab_limit && (sub_index == 3'(s));
    assign write_erased = write_erased_device && (sub_index == 3'(s));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slab_limit_q[s] <= '0;
      end else if (write_limit) begin
        slab_limit_q[s] <= wdata;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        erased_device_q[s] <= '0;
      end else if (write_erased) begin
        erased_device_q[s].device <= wdata[3:0];
        erased_device_q[s].valid  <= wdata[8];
      end
    end
  end

  // Zero-range arguments and their end, summed ahead of the command write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zero_start_q <= '0;
    end else if (write_zero_start) begin
      zero_start_q <= wdata;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zero_count_q <= '0;
    end else if (write_zero_count) begin
      zero_count_q <= wdata;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zero_end_q <= '0;
    end else begin
      zero_end_q <= {1'b0, zero_start_q} + {1'b0, zero_count_q};
    end
  end

  // Map-table share of each subchannel, a shift because N_SUB is a power of two
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slab_base_q <= SLAB_BASE_RESET;
    end else begin
      slab_base_q <= reg_t'(({1'b0, host_pages_q} + 33'(4 * SUBCHANNELS - 1)) >> SUB_SHIFT);
    end
  end

  // Commands
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
    end else if (cmd_start || cmd_csr_done) begin
      busy_q <= cmd_start;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_q <= CMD_NONE;
    end else if (cmd_start) begin
      last_q <= cmd_bits;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_valid_q <= 1'b0;
    end else if (cmd_start || cmd_csr_ready) begin
      cmd_valid_q <= cmd_start;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_q <= '0;
    end else if (cmd_start) begin
      cmd_q.kind <= cmd_bits;
      cmd_q.zero_start <= zero_start_q;
      cmd_q.zero_count <= zero_count_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
    end else if (cmd_csr_done && (last_q == CMD_INIT)) begin
      init_done_q <= 1'b1;
    end
  end

  assign csr_cmd_valid = cmd_valid_q;
  assign csr_cmd = cmd_q;
  assign csr_host_init_busy = busy_q && (last_q == CMD_INIT);
  assign csr_unit_init_done = init_done_q;

  // Capacity warning and corrected-codeword level
  for (genvar s = 0; s < MAX_SUBCHANNELS; s++) begin : g_low
    if (s < SUBCHANNELS) begin : g_present
      assign sub_low[s] = (alloc_csr_free_stripes[s] < capacity_low_q);
    end else begin : g_absent
      assign sub_low[s] = 1'b0;
    end
  end

  assign capacity_low_next = (capacity_low_q != '0) && (sub_low != '0);
  assign corrected_reached_next = (corrected_threshold_q != '0) &&
      (err_count[ERR_CORRECTED] >= corrected_threshold_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capacity_warn_q <= 1'b0;
      corrected_reached_q <= 1'b0;
    end else begin
      capacity_warn_q <= capacity_low_next;
      corrected_reached_q <= corrected_reached_next;
    end
  end

  // Interrupt events
  assign int_event[INT_INIT_DONE] = cmd_csr_done && (last_q == CMD_INIT);
  assign int_event[INT_CMD_DONE] = cmd_csr_done && (last_q != CMD_INIT);
  assign int_event[INT_CAPACITY_LOW] = unit_csr_strobe.evict_withdrawn ||
      (capacity_low_next && !capacity_warn_q);
  assign int_event[INT_UNCORRECTABLE] = (unit_csr_strobe.err.uncorrectable != '0) ||
      (unit_csr_strobe.err.inline_uncorrectable != '0) || (unit_csr_strobe.err.format != '0);
  assign int_event[INT_CORRECTED_THRESHOLD] = corrected_reached_next && !corrected_reached_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_enable_q <= '0;
    end else if (write_int_enable) begin
      int_enable_q <= wdata[INT_EVENTS-1:0];
    end
  end

  // An event in the cycle of its clear leaves the bit set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_raw_q <= '0;
    end else if (write_int_status || (int_event != '0)) begin
      int_raw_q <= (int_raw_q & ~(write_int_status ? wdata[INT_EVENTS-1:0] : '0)) | int_event;
    end
  end

  assign irq = (int_status != '0);

  // Settings out
  always_comb begin
    csr_unit_cfg = '0;
    csr_unit_cfg.deflate_enable = deflate_enable_q;
    csr_unit_cfg.seg_log2 = seg_log2_q;
    csr_unit_cfg.mu_blk = mu_blk_q;
    csr_unit_cfg.mu_huff = mu_huff_q;
    csr_unit_cfg.phi = phi_q;
    csr_unit_cfg.free_frame_low = free_frame_low_q;
    csr_unit_cfg.scrub_interval = scrub_interval_q;
    csr_unit_cfg.host_pages = host_pages_q;
    csr_unit_cfg.open_pages = init_done_q ? host_pages_q : '0;
    csr_unit_cfg.slab_base = slab_base_q;
    csr_unit_cfg.capacity_low = capacity_low_q;
    csr_unit_cfg.dram_latency = dram_latency_q;
    for (int s = 0; s < MAX_SUBCHANNELS; s++) begin
      if (s < SUBCHANNELS) begin
        csr_unit_cfg.slab_limit[s] = slab_limit_q[s];
        csr_unit_cfg.erased_device[s] = erased_device_q[s];
      end
    end
  end

  // Counters, statistics and log
  rga_csr_counters counters (
      .clk(clk),
      .rst_n(rst_n),
      .unit_csr_incr(unit_csr_strobe.err),
      .apb_csr_clear(write_err),
      .csr_apb_count(err_count)
  );

  rga_csr_stats stats (
      .clk(clk),
      .rst_n(rst_n),
      .unit_csr_stat(unit_csr_strobe.stat),
      .cmd_csr_init_done(int_event[INT_INIT_DONE]),
      .csr_stat_host_pages(host_pages_q),
      .apb_stat_read(access_read && stat_read),
      .apb_stat_mode(addr[7:5]),
      .apb_stat_word(addr[4:2]),
      .stat_apb_rdata(stat_rdata)
  );

  rga_csr_log error_log (
      .clk(clk),
      .rst_n(rst_n),
      .unit_csr_log(unit_csr_strobe.log),
      .apb_log_clear(write_log_clear),
      .log_apb_entry(log_entry)
  );

endmodule
