// Front-end cluster testbench: host traffic against behavioural stand-ins for
// the compressors, the allocator, the decoders and the map-table stripes
module tb_front;

  import rga_pkg::*;
  import rga_host_pkg::*;
  import rga_pbuf_pkg::*;
  import rga_map_pkg::*;
  import rga_chan_pkg::*;
  import rga_lzd_pkg::*;
  import rga_csr_pkg::*;
  import rga_top_pkg::*;

  localparam rga_cfg_t CFG = CFG_REDUCED;
  localparam int unsigned S = CFG.subchannels;
  localparam int unsigned C = CFG.compressors;
  localparam int unsigned A = CFG.host_addr_width;
  localparam int unsigned HOST_PAGES = 1 << CFG.page_width;
  localparam int unsigned PAGES = 28;
  localparam int unsigned LINES = LINES_PER_PAGE;
  localparam int unsigned IDS = 8;
  localparam int unsigned TRAFFIC_CYCLES = 60000;
  localparam int unsigned WATCHDOG_CYCLES = 20000;
  localparam int unsigned SLAB_BASE = HOST_PAGES / (4 * S);

  // Decoded host lines of this line come back with an error
  localparam int ERROR_PAGE = 13;
  localparam int ERROR_LINE = 7;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = !clk;

  // DUT ports
  axi_id_t s_axi_awid;
  logic [A-1:0] s_axi_awaddr;
  logic s_axi_awvalid;
  logic s_axi_awready;
  line_data_t s_axi_wdata;
  line_mask_t s_axi_wstrb;
  logic s_axi_wvalid;
  logic s_axi_wready;
  axi_id_t s_axi_bid;
  logic [1:0] s_axi_bresp;
  logic s_axi_bvalid;
  logic s_axi_bready;
  axi_id_t s_axi_arid;
  logic [A-1:0] s_axi_araddr;
  logic s_axi_arvalid;
  logic s_axi_arready;
  axi_id_t s_axi_rid;
  line_data_t s_axi_rdata;
  logic [1:0] s_axi_rresp;
  logic s_axi_rlast;
  logic s_axi_rvalid;
  logic s_axi_rready;

  csr_cfg_t csr_cfg;
  logic csr_front_host_open;
  logic csr_cmd_valid;
  logic cmd_csr_ready;
  csr_cmd_t csr_cmd;
  logic cmd_csr_done;
  logic front_mem_alloc_init;
  logic mem_front_alloc_busy;
  logic front_top_ready;
  logic front_top_idle;
  logic [15:0] front_csr_free_frames;
  csr_stat_event_t front_csr_stat;
  logic front_csr_map_corrected;
  logic front_csr_map_error_valid;
  map_error_t front_csr_map_error;
  logic front_csr_poisoned;
  logic front_comp_line_valid[C];
  logic comp_front_line_ready[C];
  pbuf_stream_line_t front_comp_line[C];
  logic comp_front_commit_valid;
  logic front_comp_commit_ready;
  evict_commit_t comp_front_commit;
  logic comp_front_withdraw_valid;
  logic front_comp_withdraw_ready;
  evict_job_t comp_front_withdraw;
  logic front_mem_read_valid;
  logic mem_front_read_ready;
  top_read_req_t front_mem_read;
  logic mem_front_line_valid;
  dec_line_t mem_front_line;
  logic mem_front_fill_valid;
  logic front_mem_fill_ready;
  lzd_fill_line_t mem_front_fill;
  logic front_mem_meta_read_valid[S];
  logic mem_front_meta_read_ready[S];
  chan_meta_read_t front_mem_meta_read[S];
  logic mem_front_meta_rsp_valid[S];
  logic front_mem_meta_rsp_ready[S];
  chan_meta_rsp_t mem_front_meta_rsp[S];
  logic front_mem_meta_write_valid[S];
  logic mem_front_meta_write_ready[S];
  stripe_write_t front_mem_meta_write[S];
  logic mem_front_meta_done_valid[S];
  chan_write_done_t mem_front_meta_done[S];

  // Map-table check on a decoder of its own
  logic front_mem_rsdec_valid;
  logic mem_front_rsdec_ready;
  rga_integ_pkg::rs_request_t front_mem_rsdec_request;
  logic mem_front_rsdec_valid;
  rga_integ_pkg::rs_result_t mem_front_rsdec_result;

  rga_integ_rsdec_share #(
      .REQUESTERS(1)
  ) rsdec (
      .clk(clk),
      .rst_n(rst_n),
      .user_rsdec_valid(front_mem_rsdec_valid),
      .rsdec_user_ready(mem_front_rsdec_ready),
      .user_rsdec_request(front_mem_rsdec_request),
      .rsdec_user_valid(mem_front_rsdec_valid),
      .rsdec_user_result(mem_front_rsdec_result)
  );
  logic front_mem_free_valid;
  logic mem_front_free_ready;
  slab_free_t front_mem_free;
  logic front_mem_reader_enter;
  epoch_t mem_front_reader_epoch;
  logic front_mem_reader_leave;
  epoch_t front_mem_reader_leave_epoch;
  logic mem_front_retry;
  logic mem_front_poison_valid;
  logic front_mem_poison_ready;
  top_poison_t mem_front_poison;

  rga_top_front #(
      .CFG(CFG)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axi_awid(s_axi_awid),
      .s_axi_awaddr(s_axi_awaddr),
      .s_axi_awlen(8'd0),
      .s_axi_awsize(3'd6),
      .s_axi_awburst(2'b01),
      .s_axi_awlock(1'b0),
      .s_axi_awcache(4'd0),
      .s_axi_awprot(3'd0),
      .s_axi_awqos(4'd0),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata(s_axi_wdata),
      .s_axi_wstrb(s_axi_wstrb),
      .s_axi_wlast(1'b1),
      .s_axi_wvalid(s_axi_wvalid),
      .s_axi_wready(s_axi_wready),
      .s_axi_bid(s_axi_bid),
      .s_axi_bresp(s_axi_bresp),
      .s_axi_bvalid(s_axi_bvalid),
      .s_axi_bready(s_axi_bready),
      .s_axi_arid(s_axi_arid),
      .s_axi_araddr(s_axi_araddr),
      .s_axi_arlen(8'd0),
      .s_axi_arsize(3'd6),
      .s_axi_arburst(2'b01),
      .s_axi_arlock(1'b0),
      .s_axi_arcache(4'd0),
      .s_axi_arprot(3'd0),
      .s_axi_arqos(4'd0),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid(s_axi_rid),
      .s_axi_rdata(s_axi_rdata),
      .s_axi_rresp(s_axi_rresp),
      .s_axi_rlast(s_axi_rlast),
      .s_axi_rvalid(s_axi_rvalid),
      .s_axi_rready(s_axi_rready),
      .csr_cfg(csr_cfg),
      .csr_front_host_open(csr_front_host_open),
      .csr_cmd_valid(csr_cmd_valid),
      .cmd_csr_ready(cmd_csr_ready),
      .csr_cmd(csr_cmd),
      .cmd_csr_done(cmd_csr_done),
      .front_mem_alloc_init(front_mem_alloc_init),
      .mem_front_alloc_busy(mem_front_alloc_busy),
      .front_top_ready(front_top_ready),
      .front_top_idle(front_top_idle),
      .front_csr_free_frames(front_csr_free_frames),
      .front_csr_stat(front_csr_stat),
      .front_csr_map_corrected(front_csr_map_corrected),
      .front_csr_map_error_valid(front_csr_map_error_valid),
      .front_csr_map_error(front_csr_map_error),
      .front_csr_poisoned(front_csr_poisoned),
      .front_comp_line_valid(front_comp_line_valid),
      .comp_front_line_ready(comp_front_line_ready),
      .front_comp_line(front_comp_line),
      .comp_front_commit_valid(comp_front_commit_valid),
      .front_comp_commit_ready(front_comp_commit_ready),
      .comp_front_commit(comp_front_commit),
      .comp_front_withdraw_valid(comp_front_withdraw_valid),
      .front_comp_withdraw_ready(front_comp_withdraw_ready),
      .comp_front_withdraw(comp_front_withdraw),
      .front_mem_read_valid(front_mem_read_valid),
      .mem_front_read_ready(mem_front_read_ready),
      .front_mem_read(front_mem_read),
      .mem_front_line_valid(mem_front_line_valid),
      .mem_front_line(mem_front_line),
      .mem_front_fill_valid(mem_front_fill_valid),
      .front_mem_fill_ready(front_mem_fill_ready),
      .mem_front_fill(mem_front_fill),
      .front_mem_meta_read_valid(front_mem_meta_read_valid),
      .mem_front_meta_read_ready(mem_front_meta_read_ready),
      .front_mem_meta_read(front_mem_meta_read),
      .mem_front_meta_rsp_valid(mem_front_meta_rsp_valid),
      .front_mem_meta_rsp_ready(front_mem_meta_rsp_ready),
      .mem_front_meta_rsp(mem_front_meta_rsp),
      .front_mem_meta_write_valid(front_mem_meta_write_valid),
      .mem_front_meta_write_ready(mem_front_meta_write_ready),
      .front_mem_meta_write(front_mem_meta_write),
      .mem_front_meta_done_valid(mem_front_meta_done_valid),
      .mem_front_meta_done(mem_front_meta_done),
      .front_mem_rsdec_valid(front_mem_rsdec_valid),
      .mem_front_rsdec_ready(mem_front_rsdec_ready),
      .front_mem_rsdec_request(front_mem_rsdec_request),
      .mem_front_rsdec_valid(mem_front_rsdec_valid),
      .mem_front_rsdec_result(mem_front_rsdec_result),
      .front_mem_free_valid(front_mem_free_valid),
      .mem_front_free_ready(mem_front_free_ready),
      .front_mem_free(front_mem_free),
      .front_mem_reader_enter(front_mem_reader_enter),
      .mem_front_reader_epoch(mem_front_reader_epoch),
      .front_mem_reader_leave(front_mem_reader_leave),
      .front_mem_reader_leave_epoch(front_mem_reader_leave_epoch),
      .mem_front_retry(mem_front_retry),
      .mem_front_poison_valid(mem_front_poison_valid),
      .front_mem_poison_ready(front_mem_poison_ready),
      .mem_front_poison(mem_front_poison)
  );

  // Bookkeeping
  int unsigned errors;
  longint unsigned cycle;
  longint unsigned last_progress;
  bit traffic_on;
  bit init_done;

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) begin
      $display("[%0d] ERROR: %s", cycle, message);
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Host model: bytes and outstanding requests per line
  logic [7:0] model_byte[PAGES][LINES][LINE_BYTES];
  int unsigned line_reads[PAGES][LINES];
  bit line_write[PAGES][LINES];

  typedef struct {
    int page;
    int line;
    line_data_t data;
    logic [1:0] resp;
    bit is_write;
  } expect_t;

  expect_t expect_read[IDS][$];
  expect_t expect_write[IDS][$];
  int unsigned reads_done;
  int unsigned writes_done;
  int unsigned hits_seen;
  int unsigned decerr_seen;
  int unsigned slverr_seen;

  // Test pages share map-cache set 0, so the map lines thrash through the
  // walker and the write-back buffer
  function automatic int dut_page(input int page);
    return page * 64 + (page % 4);
  endfunction

  function automatic line_data_t model_line(input int page, input int line);
    line_data_t value;
    for (int b = 0; b < LINE_BYTES; b++) begin
      value[8*b+:8] = model_byte[page][line][b];
    end
    return value;
  endfunction

  // Request generator
  bit ar_pending;
  bit aw_pending;
  bit w_pending;
  int unsigned request_rate;

  task automatic issue_requests();
    int page;
    int line;
    int id;
    if (!ar_pending && ($urandom_range(99) < request_rate)) begin
      page = $urandom_range(PAGES - 1);
      line = $urandom_range(LINES - 1);
      id   = $urandom_range(IDS - 1);
      if (!line_write[page][line]) begin
        expect_t entry;
        entry.page = page;
        entry.line = line;
        entry.data = init_done ? model_line(page, line) : '0;
        entry.resp = init_done ? 2'b00 : 2'b11;
        entry.is_write = 1'b0;
        expect_read[id].push_back(entry);
        line_reads[page][line]++;
        s_axi_arid <= axi_id_t'(id);
        s_axi_araddr <= A'((dut_page(page) << PAGE_OFFSET_WIDTH) | (line << 6));
        s_axi_arvalid <= 1'b1;
        ar_pending = 1'b1;
      end
    end
    if (!aw_pending && !w_pending && ($urandom_range(99) < request_rate)) begin
      page = $urandom_range(PAGES - 1);
      line = $urandom_range(LINES - 1);
      id   = $urandom_range(IDS - 1);
      if (!line_write[page][line] && (line_reads[page][line] == 0)) begin
        expect_t entry;
        line_data_t data;
        line_mask_t strobe;
        for (int b = 0; b < LINE_BYTES; b += 4) begin
          data[8*b+:32] = $urandom;
        end
        case ($urandom_range(
            3
        ))
          0: strobe = '1;
          1: strobe = {$urandom, $urandom};
          2: strobe = line_mask_t'({$urandom} & 32'h0000_ffff) << ($urandom_range(3) * 16);
          default: strobe = '1;
        endcase
        if (init_done) begin
          for (int b = 0; b < LINE_BYTES; b++) begin
            if (strobe[b]) begin
              model_byte[page][line][b] = data[8*b+:8];
            end
          end
        end
        entry.page = page;
        entry.line = line;
        entry.data = '0;
        entry.resp = init_done ? 2'b00 : 2'b11;
        entry.is_write = 1'b1;
        expect_write[id].push_back(entry);
        line_write[page][line] = 1'b1;
        s_axi_awid <= axi_id_t'(id);
        s_axi_awaddr <= A'((dut_page(page) << PAGE_OFFSET_WIDTH) | (line << 6));
        s_axi_awvalid <= 1'b1;
        s_axi_wdata <= data;
        s_axi_wstrb <= strobe;
        s_axi_wvalid <= 1'b1;
        aw_pending = 1'b1;
        w_pending  = 1'b1;
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_pending = 1'b0;
      aw_pending = 1'b0;
      w_pending  = 1'b0;
      s_axi_arvalid <= 1'b0;
      s_axi_awvalid <= 1'b0;
      s_axi_wvalid  <= 1'b0;
    end else begin
      if (s_axi_arvalid && s_axi_arready) begin
        s_axi_arvalid <= 1'b0;
        ar_pending = 1'b0;
      end
      if (s_axi_awvalid && s_axi_awready) begin
        s_axi_awvalid <= 1'b0;
        aw_pending = 1'b0;
      end
      if (s_axi_wvalid && s_axi_wready) begin
        s_axi_wvalid <= 1'b0;
        w_pending = 1'b0;
      end
      if (traffic_on) begin
        issue_requests();
      end
    end
  end

  // Responses
  always @(posedge clk) begin
    if (!rst_n) begin
      s_axi_rready <= 1'b0;
      s_axi_bready <= 1'b0;
    end else begin
      s_axi_rready <= ($urandom_range(99) < 80);
      s_axi_bready <= ($urandom_range(99) < 80);
      if (s_axi_rvalid && s_axi_rready) begin
        if (expect_read[s_axi_rid].size() == 0) begin
          fail($sformatf("R with ID %0d and no read outstanding", s_axi_rid));
        end else begin
          expect_t entry;
          entry = expect_read[s_axi_rid].pop_front();
          if ((entry.page == ERROR_PAGE) && (entry.line == ERROR_LINE) &&
              (s_axi_rresp == 2'b10) && (s_axi_rdata == '0)) begin
            slverr_seen++;
          end else if ((s_axi_rresp != entry.resp) || (s_axi_rdata != entry.data)) begin
            fail($sformatf(
                 "read page %0d line %0d: resp %0d data %h, expected resp %0d data %h",
                 entry.page,
                 entry.line,
                 s_axi_rresp,
                 s_axi_rdata[63:0],
                 entry.resp,
                 entry.data[63:0]
                 ));
          end
          if (entry.resp == 2'b11) begin
            decerr_seen++;
          end
          line_reads[entry.page][entry.line]--;
          reads_done++;
          last_progress <= cycle;
        end
      end
      if (s_axi_bvalid && s_axi_bready) begin
        if (expect_write[s_axi_bid].size() == 0) begin
          fail($sformatf("B with ID %0d and no write outstanding", s_axi_bid));
        end else begin
          expect_t entry;
          entry = expect_write[s_axi_bid].pop_front();
          if (s_axi_bresp != entry.resp) begin
            fail($sformatf(
                 "write page %0d line %0d: resp %0d, expected %0d",
                 entry.page,
                 entry.line,
                 s_axi_bresp,
                 entry.resp
                 ));
          end
          line_write[entry.page][entry.line] = 1'b0;
          writes_done++;
          last_progress <= cycle;
        end
      end
    end
  end

  // Slabs written by the compressor stand-in, never reused
  typedef struct {
    int page;
    map_entry_t entry;
    line_data_t image[LINES];
    bit freed;
  } slab_t;

  slab_t slabs[$];
  map_entry_t last_entry[int];
  int last_image[int];
  stripe_addr_t next_stripe[S];
  int unsigned commits;
  int unsigned withdraws;
  int unsigned frees;
  int unsigned zero_commits;
  int unsigned commits_applied;

  function automatic int expanded_length(input map_entry_t entry);
    int chunks;
    int total;
    chunks = ((entry.mode == MODE_LZ4_4K) || (entry.mode == MODE_DEFL_4K)) ? 1 : 4;
    total  = 0;
    for (int c = 0; c < chunks; c++) begin
      total += int'(entry.chunk_len[c]) + 4 * (1 << entry.seg_log2);
    end
    return total;
  endfunction

  function automatic map_entry_t make_entry(input int page, input int sub);
    map_entry_t entry;
    int codewords;
    int data_count;
    int ecc_count;
    entry = '0;
    case ($urandom_range(
        3
    ))
      0: begin
        entry.mode = MODE_RAW;
        entry.seg_log2 = 2'($urandom_range(2));
        for (int c = 0; c < 4; c++) entry.chunk_len[c] = 13'd1024;
      end
      1: begin
        entry.mode = MODE_LZ4_4K;
        entry.seg_log2 = 2'd2;
        entry.chunk_len[0] = 13'($urandom_range(3900, 20));
      end
      2: begin
        entry.mode = MODE_LZ4_1K;
        entry.seg_log2 = 2'($urandom_range(2));
        for (int c = 0; c < 4; c++) entry.chunk_len[c] = 13'($urandom_range(960, 5));
      end
      default: begin
        entry.mode = MODE_DEFL_1K;
        entry.seg_log2 = 2'($urandom_range(2));
        for (int c = 0; c < 4; c++) entry.chunk_len[c] = 13'($urandom_range(960, 5));
      end
    endcase
    codewords = (expanded_length(entry) + 63) / 64;
    data_count = (64 * codewords + 79) / 80;
    ecc_count = (16 * codewords + 79) / 80;
    entry.sub = sub_t'(sub);
    entry.slab_class = slab_class_t'(data_count + ecc_count);
    entry.start_stripe = next_stripe[sub];
    next_stripe[sub] += stripe_addr_t'(data_count + ecc_count);
    return entry;
  endfunction

  // Conversion of a raw page by a poison request: the page under test, the
  // slab and chunk whose fill lines fail, and what its evictions streamed
  int convert_page;
  bit fill_fault;
  int fill_fault_slab;
  int fill_fault_chunk;
  bit [LINES-1:0] convert_poisoned;
  int unsigned convert_streams;
  int unsigned convert_fill_jobs;
  int unsigned poisoned_count;

  always @(posedge clk) begin
    if (rst_n && front_csr_poisoned) poisoned_count++;
  end

  // Compressor stand-in: collect the page, then commit or withdraw it.
  // With +stream_stalls the line handshake also stops in random bursts, so
  // evictions slow down and writes back up behind the frames they wait for.
  bit allow_withdraw;
  bit stream_stalls;
  int stream_stall_left;
  int unsigned stream_stall_cycles;
  bit stream_take;
  line_data_t stream_image[LINES];
  bit stream_done;
  int stream_wait;
  page_t stream_page;
  frame_t stream_frame;

  always @(posedge clk) begin
    if (!rst_n) begin
      comp_front_line_ready[0]  <= 1'b0;
      comp_front_commit_valid   <= 1'b0;
      comp_front_withdraw_valid <= 1'b0;
      stream_done = 1'b0;
      stream_stall_left = 0;
    end else begin
      if (stream_stall_left > 0) begin
        stream_stall_left--;
        stream_stall_cycles++;
      end else if (stream_stalls && ($urandom_range(999) < 20)) begin
        stream_stall_left = $urandom_range(80, 2);
      end
      stream_take = ($urandom_range(99) < 70);
      comp_front_line_ready[0] <= !stream_done && (stream_stall_left == 0) && stream_take;
      if (front_comp_line_valid[0] && comp_front_line_ready[0]) begin
        stream_image[front_comp_line[0].line] = front_comp_line[0].data;
        if (front_comp_line[0].poison) begin
          if ((convert_page >= 0) && (front_comp_line[0].page == page_t'(dut_page(
                  convert_page
              )))) begin
            convert_poisoned[front_comp_line[0].line] = 1'b1;
          end else begin
            fail("streamed line poisoned");
          end
        end
        if (front_comp_line[0].last && (convert_page >= 0) &&
            (front_comp_line[0].page == page_t'(dut_page(
                convert_page
            )))) begin
          convert_streams++;
        end
        if (front_comp_line[0].last) begin
          stream_done  = 1'b1;
          stream_wait  = $urandom_range(200, 20);
          stream_page  = front_comp_line[0].page;
          stream_frame = front_comp_line[0].frame;
          comp_front_line_ready[0] <= 1'b0;
        end
      end
      if (comp_front_commit_valid && front_comp_commit_ready) begin
        last_entry[int'(comp_front_commit.page)] = comp_front_commit.entry;
        last_image[int'(comp_front_commit.page)] = slabs.size() - 1;
        commits_applied++;
        comp_front_commit_valid <= 1'b0;
        stream_done = 1'b0;
      end
      if (comp_front_withdraw_valid && front_comp_withdraw_ready) begin
        comp_front_withdraw_valid <= 1'b0;
        stream_done = 1'b0;
      end
      if (stream_done && !comp_front_commit_valid && !comp_front_withdraw_valid) begin
        if (stream_wait > 0) begin
          stream_wait--;
        end else if (allow_withdraw && ($urandom_range(99) < 10)) begin
          comp_front_withdraw.page  <= stream_page;
          comp_front_withdraw.frame <= stream_frame;
          comp_front_withdraw_valid <= 1'b1;
          withdraws++;
        end else begin
          slab_t slab;
          bit zero_page;
          zero_page = 1'b1;
          for (int l = 0; l < LINES; l++) begin
            if (stream_image[l] != '0) zero_page = 1'b0;
          end
          slab.page  = int'(stream_page);
          slab.freed = 1'b0;
          for (int l = 0; l < LINES; l++) slab.image[l] = stream_image[l];
          if (zero_page) begin
            slab.entry = '0;
            zero_commits++;
          end else begin
            slab.entry = make_entry(int'(stream_page), $urandom_range(S - 1));
          end
          slabs.push_back(slab);
          comp_front_commit.page  <= stream_page;
          comp_front_commit.frame <= stream_frame;
          comp_front_commit.entry <= slab.entry;
          comp_front_commit_valid <= 1'b1;
          commits++;
        end
      end
    end
  end

  // Expected job fields, worked out from the Storage format chapter
  function automatic bit find_slab(input sub_t sub, input stripe_addr_t stripe, output int index);
    for (int k = slabs.size() - 1; k >= 0; k--) begin
      if ((slabs[k].entry.mode != MODE_ZERO) && (slabs[k].entry.sub == sub) &&
          (stripe >= slabs[k].entry.start_stripe) &&
          (stripe < slabs[k].entry.start_stripe + stripe_addr_t'(slabs[k].entry.slab_class))) begin
        index = k;
        return 1'b1;
      end
    end
    index = -1;
    return 1'b0;
  endfunction

  task automatic check_job(input top_read_req_t job, input map_entry_t entry, input bit fill);
    int chunk;
    int n;
    int offset;
    int bytes;
    int length;
    int segment;
    int first_line;
    int out_len;
    bit raw_line;
    n = 1 << entry.seg_log2;
    raw_line = !fill && (entry.mode == MODE_RAW);
    chunk = ((entry.mode == MODE_LZ4_4K) || (entry.mode == MODE_DEFL_4K)) ? 0 :
        int'(job.decode.req_line) / 16;
    if (fill) chunk = int'(job.decode.first_line) / 16;
    offset = 0;
    for (int c = 0; c < chunk; c++) offset += int'(entry.chunk_len[c]) + 4 * n;
    if (raw_line) begin
      segment = (int'(job.decode.req_line) % 16) * 64 / (1024 / n);
      offset += segment * (1024 / n + 4);
      length = 1024 / n;
      bytes = length + 4;
      first_line = chunk * 16 + segment * (16 / n);
      out_len = length;
    end else begin
      length = int'(entry.chunk_len[chunk]);
      bytes = length + 4 * n;
      first_line = chunk * 16;
      out_len = ((entry.mode == MODE_LZ4_4K) || (entry.mode == MODE_DEFL_4K)) ? 4096 : 1024;
    end
    if ((job.disp.job.first_stripe != entry.start_stripe + stripe_addr_t'(offset / 80)) ||
        (int'(job.disp.job.first_offset) != offset % 80) ||
        (int'(job.disp.job.stripe_count) != (offset + bytes - 1) / 80 - offset / 80 + 1) ||
        (int'(job.disp.job.chunk_len) != length) || (job.disp.job.skip_bytes != '0) ||
        (job.disp.job.seg_log2 != (raw_line ? 2'd0 : entry.seg_log2)) ||
        (int'(job.decode.first_line) != first_line) || (int'(job.decode.chunk_len) != out_len) ||
        (job.disp.mode != entry.mode) || (job.disp.sub != entry.sub)) begin
      fail($sformatf(
           "job fields: mode %0d line %0d stripe %0d+%0d count %0d len %0d first_line %0d",
           entry.mode,
           job.decode.req_line,
           job.disp.job.first_stripe,
           job.disp.job.first_offset,
           job.disp.job.stripe_count,
           job.disp.job.chunk_len,
           job.decode.first_line
           ));
    end
  endtask

  // Decoder stand-in: lines come back after a random delay
  typedef struct {
    longint unsigned due;
    dec_line_t line;
  } host_line_t;

  typedef struct {
    longint unsigned due;
    lzd_fill_line_t  line;
  } fill_line_t;

  host_line_t host_lines[$];
  fill_line_t fill_lines[$];
  int unsigned host_jobs;
  int unsigned fill_jobs;
  int readers[16];
  epoch_t epoch_q;

  // A host job of one chosen page can be held back, so a directed test can
  // raise its poison request before its failed line is released
  bit hold_next_job;
  int hold_page;
  bit held_valid;
  read_tag_t held_tag;
  frame_t held_frame;
  map_entry_t held_entry;
  host_line_t held_line;

  always @(posedge clk) begin
    if (!rst_n) begin
      mem_front_read_ready <= 1'b0;
      mem_front_line_valid <= 1'b0;
      mem_front_fill_valid <= 1'b0;
      host_lines.delete();
      fill_lines.delete();
      hold_next_job = 1'b0;
      held_valid = 1'b0;
    end else begin
      mem_front_read_ready <= ($urandom_range(99) < 60);
      if (front_mem_read_valid && mem_front_read_ready) begin
        int index;
        bit fill;
        fill = (front_mem_read.disp.job.kind == JOB_FILL);
        if (!find_slab(front_mem_read.disp.sub, front_mem_read.disp.job.first_stripe, index)) begin
          fail($sformatf(
               "job names no slab: sub %0d stripe %0d",
               front_mem_read.disp.sub,
               front_mem_read.disp.job.first_stripe
               ));
        end else begin
          check_job(front_mem_read, slabs[index].entry, fill);
          if (slabs[index].freed) begin
            fail("job reads a freed slab");
          end
          if (fill) begin
            int count;
            fill_jobs++;
            if ((convert_page >= 0) && (slabs[index].page == dut_page(convert_page))) begin
              convert_fill_jobs++;
            end
            count = ((slabs[index].entry.mode == MODE_LZ4_4K) ||
                     (slabs[index].entry.mode == MODE_DEFL_4K)) ? 64 : 16;
            for (int l = 0; l < count; l++) begin
              fill_line_t item;
              item.due = cycle + 30 + l;
              item.line.frame = front_mem_read.decode.frame;
              item.line.line = line_t'(int'(front_mem_read.decode.first_line) + l);
              item.line.data = slabs[index].image[int'(front_mem_read.decode.first_line)+l];
              item.line.error = 1'b0;
              if (fill_fault && (index == fill_fault_slab) &&
                  (int'(front_mem_read.decode.first_line) / 16 == fill_fault_chunk)) begin
                item.line.data  = '0;
                item.line.error = 1'b1;
              end
              fill_lines.push_back(item);
            end
          end else begin
            host_line_t item;
            host_jobs++;
            item.due = cycle + $urandom_range(60, 20);
            item.line.tag = front_mem_read.decode.tag;
            item.line.line = front_mem_read.decode.req_line;
            item.line.data = slabs[index].image[front_mem_read.decode.req_line];
            item.line.error = 1'b0;
            if ((slabs[index].page == dut_page(
                    ERROR_PAGE
                )) && (int'(front_mem_read.decode.req_line) == ERROR_LINE)) begin
              item.line.data  = '0;
              item.line.error = 1'b1;
            end
            if (hold_next_job && (slabs[index].page == dut_page(hold_page))) begin
              hold_next_job = 1'b0;
              held_valid = 1'b1;
              held_tag = front_mem_read.decode.tag;
              held_frame = front_mem_read.decode.frame;
              held_entry = slabs[index].entry;
              item.line.data = '0;
              item.line.error = 1'b1;
              held_line = item;
            end else begin
              host_lines.push_back(item);
            end
          end
        end
      end

      mem_front_line_valid <= 1'b0;
      for (int k = 0; k < host_lines.size(); k++) begin
        if (host_lines[k].due <= cycle) begin
          mem_front_line_valid <= 1'b1;
          mem_front_line <= host_lines[k].line;
          host_lines.delete(k);
          break;
        end
      end

      if (mem_front_fill_valid && front_mem_fill_ready) begin
        mem_front_fill_valid <= 1'b0;
        void'(fill_lines.pop_front());
      end
      if ((!mem_front_fill_valid || front_mem_fill_ready) && (fill_lines.size() > 0)) begin
        if (fill_lines[0].due <= cycle) begin
          mem_front_fill_valid <= 1'b1;
          mem_front_fill <= fill_lines[0].line;
        end
      end
    end
  end

  // Reader epochs and deferred frees
  always @(posedge clk) begin
    if (!rst_n) begin
      epoch_q <= '0;
      mem_front_free_ready <= 1'b0;
      for (int e = 0; e < 16; e++) readers[e] = 0;
    end else begin
      mem_front_free_ready <= ($urandom_range(99) < 50);
      if (front_mem_reader_enter) begin
        readers[epoch_q]++;
      end
      if (front_mem_reader_leave) begin
        if (readers[front_mem_reader_leave_epoch] == 0) begin
          fail("reader leaves an epoch without readers");
        end else begin
          readers[front_mem_reader_leave_epoch]--;
        end
      end
      if (front_mem_free_valid && mem_front_free_ready) begin
        int index;
        frees++;
        if (!find_slab(
                front_mem_free.sub, front_mem_free.start_stripe, index
            ) || (slabs[index].entry.start_stripe != front_mem_free.start_stripe) ||
                (slabs[index].entry.slab_class != front_mem_free.slab_class)) begin
          fail("free of an unknown slab");
        end else if (slabs[index].freed) begin
          fail("slab freed twice");
        end else begin
          slabs[index].freed = 1'b1;
        end
        epoch_q <= epoch_q + 1'b1;
      end
    end
  end

  assign mem_front_reader_epoch = epoch_q;

  // Allocator stand-in
  int alloc_busy_count;

  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_busy_count = 0;
      mem_front_alloc_busy <= 1'b0;
      mem_front_retry <= 1'b0;
    end else begin
      if (front_mem_alloc_init) begin
        alloc_busy_count = 12;
      end else if (alloc_busy_count > 0) begin
        alloc_busy_count--;
      end
      mem_front_alloc_busy <= (alloc_busy_count > 0);
      mem_front_retry <= ($urandom_range(999) < 5);
    end
  end

  // Map-table stripes, answered in order per subchannel
  stripe_data_t table_stripe[S][SLAB_BASE];
  typedef struct {
    longint unsigned due;
    chan_meta_rsp_t  rsp;
  } meta_rsp_t;
  typedef struct {
    longint unsigned  due;
    chan_write_done_t done;
  } meta_done_t;
  meta_rsp_t meta_rsps[S][$];
  meta_done_t meta_dones[S][$];
  int unsigned meta_reads;
  int unsigned meta_writes;

  for (genvar sub = 0; sub < S; sub++) begin : g_meta
    always @(posedge clk) begin
      if (!rst_n) begin
        mem_front_meta_read_ready[sub]  <= 1'b0;
        mem_front_meta_write_ready[sub] <= 1'b0;
        mem_front_meta_rsp_valid[sub]   <= 1'b0;
        mem_front_meta_done_valid[sub]  <= 1'b0;
        meta_rsps[sub].delete();
        meta_dones[sub].delete();
      end else begin
        mem_front_meta_read_ready[sub]  <= ($urandom_range(99) < 70);
        mem_front_meta_write_ready[sub] <= ($urandom_range(99) < 70);
        if (front_mem_meta_write_valid[sub] && mem_front_meta_write_ready[sub]) begin
          meta_done_t item;
          meta_writes++;
          if (front_mem_meta_write[sub].addr >= SLAB_BASE) begin
            fail("map-table write outside the table");
          end else begin
            table_stripe[sub][front_mem_meta_write[sub].addr] = front_mem_meta_write[sub].data;
          end
          item.due = cycle + $urandom_range(20, 2);
          item.done.kind = front_mem_meta_write[sub].kind;
          item.done.addr = front_mem_meta_write[sub].addr;
          item.done.last = front_mem_meta_write[sub].last;
          meta_dones[sub].push_back(item);
        end
        if (front_mem_meta_read_valid[sub] && mem_front_meta_read_ready[sub]) begin
          meta_rsp_t item;
          meta_reads++;
          item.due = cycle + $urandom_range(60, 10);
          item.rsp.id = front_mem_meta_read[sub].id;
          item.rsp.data = table_stripe[sub][front_mem_meta_read[sub].addr];
          meta_rsps[sub].push_back(item);
        end
        mem_front_meta_done_valid[sub] <= 1'b0;
        if ((meta_dones[sub].size() > 0) && (meta_dones[sub][0].due <= cycle)) begin
          mem_front_meta_done_valid[sub] <= 1'b1;
          mem_front_meta_done[sub] <= meta_dones[sub].pop_front().done;
        end
        if (mem_front_meta_rsp_valid[sub] && front_mem_meta_rsp_ready[sub]) begin
          mem_front_meta_rsp_valid[sub] <= 1'b0;
          void'(meta_rsps[sub].pop_front());
        end
        if (!(mem_front_meta_rsp_valid[sub] && !front_mem_meta_rsp_ready[sub])) begin
          if ((meta_rsps[sub].size() > 0) && (meta_rsps[sub][0].due <= cycle)) begin
            mem_front_meta_rsp_valid[sub] <= 1'b1;
            mem_front_meta_rsp[sub] <= meta_rsps[sub][0].rsp;
          end
        end
      end
    end
  end

  // Commands
  // A command fails like a drain, after WATCHDOG_CYCLES without a response
  task automatic run_command(input csr_cmd_e kind, input int start, input int count);
    int unsigned waited;
    waited = 0;
    csr_cmd.kind <= kind;
    csr_cmd.zero_start <= reg_t'(start);
    csr_cmd.zero_count <= reg_t'(count);
    csr_cmd_valid <= 1'b1;
    @(posedge clk);
    while (!cmd_csr_ready) begin
      @(posedge clk);
      waited++;
      if (silent_cycles(waited) > WATCHDOG_CYCLES) stall_abort("command not taken");
    end
    csr_cmd_valid <= 1'b0;
    while (!cmd_csr_done) begin
      @(posedge clk);
      waited++;
      if (silent_cycles(waited) > WATCHDOG_CYCLES) stall_abort("command did not complete");
    end
  endtask

  // Waits until every request has its response. Writes that wait for a
  // frame drain at the eviction rate, so a long backlog is not a hang: only
  // WATCHDOG_CYCLES without any response is. The run stops there, because
  // the later checks would compare against requests still in flight.
  int unsigned drain_longest;

  task automatic wait_quiet();
    int unsigned waited;
    waited = 0;
    while (ar_pending || aw_pending || w_pending || (outstanding() != 0)) begin
      @(posedge clk);
      waited++;
      if (silent_cycles(waited) > WATCHDOG_CYCLES) begin
        stall_abort("requests did not drain");
      end
    end
    if (waited > drain_longest) drain_longest = waited;
  endtask

  // Cycles without a response, counted from the start of a wait at most
  function automatic longint unsigned silent_cycles(input int unsigned waited);
    longint unsigned since;
    since = cycle - last_progress;
    return (since < longint'(waited)) ? since : longint'(waited);
  endfunction

  task automatic stall_abort(input string message);
    fail($sformatf(
         "%s: %0d requests outstanding, none answered for %0d cycles",
         message,
         outstanding(),
         WATCHDOG_CYCLES
         ));
    $display("FAIL: tb_front (%0d errors)", errors);
    $finish;
  endtask

  function automatic int outstanding();
    int total;
    total = 0;
    for (int id = 0; id < IDS; id++) total += expect_read[id].size() + expect_write[id].size();
    return total;
  endfunction

  // Stats of the run
  int unsigned stat_reads[8];
  int unsigned stat_entries;
  int unsigned zero_steps;
  always @(posedge clk) begin
    if (rst_n && front_csr_stat.read_valid) begin
      stat_reads[front_csr_stat.read_mode]++;
    end
    if (rst_n && front_csr_stat.entry_valid) begin
      stat_entries++;
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (rst_n && traffic_on && (cycle - last_progress > WATCHDOG_CYCLES)) begin
      fail("watchdog: no response for too long");
      $display("FAIL: tb_front");
      $finish;
    end
  end

  task automatic reset_models();
    for (int p = 0; p < PAGES; p++) begin
      for (int l = 0; l < LINES; l++) begin
        line_reads[p][l] = 0;
        line_write[p][l] = 1'b0;
        for (int b = 0; b < LINE_BYTES; b++) model_byte[p][l][b] = 8'h00;
      end
    end
    for (int id = 0; id < IDS; id++) begin
      expect_read[id].delete();
      expect_write[id].delete();
    end
    slabs.delete();
    last_entry.delete();
    last_image.delete();
    for (int sub = 0; sub < S; sub++) begin
      next_stripe[sub] = stripe_addr_t'(SLAB_BASE);
      for (int g = 0; g < SLAB_BASE; g++) table_stripe[sub][g] = {$urandom, $urandom};
    end
  endtask

  task automatic clear_host_model();
    for (int p = 0; p < PAGES; p++) begin
      for (int l = 0; l < LINES; l++) begin
        for (int b = 0; b < LINE_BYTES; b++) model_byte[p][l][b] = 8'h00;
      end
    end
  endtask

  task automatic bring_up();
    int unsigned ready_cycles;
    ready_cycles = 0;
    while (!front_top_ready) begin
      @(posedge clk);
      ready_cycles++;
    end
    $display("front: ready %0d cycles after reset (bound 8192)", ready_cycles);
    csr_front_host_open <= 1'b1;
  endtask

  task automatic init_and_check();
    longint unsigned start;
    start = cycle;
    run_command(CMD_INIT, 0, 0);
    $display("front: init took %0d cycles for %0d map-table stripes", cycle - start,
             HOST_PAGES / 4);
    for (int sub = 0; sub < S; sub++) begin
      for (int g = 0; g < SLAB_BASE; g++) begin
        if (table_stripe[sub][g] != '0) begin
          fail($sformatf("map-table stripe %0d of sub %0d not zeroed", g, sub));
        end
      end
    end
    csr_cfg.open_pages <= reg_t'(HOST_PAGES);
    init_done = 1'b1;
  endtask

  // Read every line of the model once, with no other traffic
  task automatic sweep_reads();
    for (int p = 0; p < PAGES; p++) begin
      for (int l = 0; l < LINES; l++) begin
        expect_t entry;
        entry.page = p;
        entry.line = l;
        entry.data = model_line(p, l);
        entry.resp = 2'b00;
        entry.is_write = 1'b0;
        expect_read[0].push_back(entry);
        line_reads[p][l]++;
        s_axi_arid <= '0;
        s_axi_araddr <= A'((dut_page(p) << PAGE_OFFSET_WIDTH) | (l << 6));
        s_axi_arvalid <= 1'b1;
        ar_pending = 1'b1;
        @(posedge clk);
        while (ar_pending) @(posedge clk);
      end
    end
    wait_quiet();
  endtask

  task automatic zero_pages(input int first, input int count);
    traffic_on = 1'b0;
    wait_quiet();
    for (int p = first; p < first + count; p++) begin
      run_command(CMD_ZERO_RANGE, dut_page(p), 1);
      last_entry[dut_page(p)] = '0;
      zero_steps++;
    end
    for (int p = first; p < first + count; p++) begin
      for (int l = 0; l < LINES; l++) begin
        for (int b = 0; b < LINE_BYTES; b++) model_byte[p][l][b] = 8'h00;
      end
    end
    traffic_on = 1'b1;
  endtask

  // One command over three pages, of which only the first is a test page
  task automatic zero_range_around(input int page);
    traffic_on = 1'b0;
    wait_quiet();
    run_command(CMD_ZERO_RANGE, dut_page(page), 3);
    for (int k = 0; k < 3; k++) last_entry[dut_page(page)+k] = '0;
    zero_steps += 3;
    for (int l = 0; l < LINES; l++) begin
      for (int b = 0; b < LINE_BYTES; b++) model_byte[page][l][b] = 8'h00;
    end
    traffic_on = 1'b1;
  endtask

  // After a flush on a quiet host, the map table and the slabs hold every page
  task automatic check_flushed();
    for (int p = 0; p < PAGES; p++) begin
      int page;
      int line_number;
      map_entry_t expected;
      map_entry_t stored;
      page = dut_page(p);
      line_number = page / 4;
      expected = last_entry.exists(page) ? last_entry[page] : '0;
      stored = map_entry_t'(table_stripe[line_number%S][line_number/S][128*(page%4)+:128]);
      if (stored != expected) begin
        fail($sformatf(
             "flush: map-table entry of page %0d is mode %0d stripe %0d, expected %0d %0d",
             p,
             stored.mode,
             stored.start_stripe,
             expected.mode,
             expected.start_stripe
             ));
      end
      for (int l = 0; l < LINES; l++) begin
        line_data_t stored_line;
        stored_line = '0;
        if ((expected.mode != MODE_ZERO) && last_image.exists(page)) begin
          stored_line = slabs[last_image[page]].image[l];
        end
        if (stored_line != model_line(p, l)) begin
          fail($sformatf("flush: page %0d line %0d not written back", p, l));
          break;
        end
      end
    end
  endtask

  task automatic flush_and_invalidate();
    longint unsigned start;
    int unsigned commits_before;
    int unsigned reads_before;
    int unsigned jobs_before;
    expect_t entry;
    traffic_on = 1'b0;
    wait_quiet();
    allow_withdraw = 1'b0;
    commits_before = commits;
    start = cycle;
    run_command(CMD_FLUSH, 0, 0);
    $display("front: flush took %0d cycles and %0d commits", cycle - start,
             commits - commits_before);
    check_flushed();
    start = cycle;
    run_command(CMD_INVALIDATE, 0, 0);
    $display("front: invalidate took %0d cycles", cycle - start);
    if (front_csr_free_frames != 16'(CFG.frames)) begin
      fail($sformatf("invalidate left %0d of %0d frames free", front_csr_free_frames, CFG.frames));
    end

    // The next read of page 0 misses the page buffer and walks the map table
    reads_before = meta_reads;
    jobs_before = host_jobs;
    entry.page = 0;
    entry.line = 0;
    entry.data = model_line(0, 0);
    entry.resp = 2'b00;
    entry.is_write = 1'b0;
    expect_read[0].push_back(entry);
    line_reads[0][0]++;
    s_axi_arid <= '0;
    s_axi_araddr <= A'(dut_page(0) << PAGE_OFFSET_WIDTH);
    s_axi_arvalid <= 1'b1;
    ar_pending = 1'b1;
    @(posedge clk);
    while (ar_pending) @(posedge clk);
    wait_quiet();
    if (meta_reads != reads_before + 1) begin
      fail($sformatf(
           "read after invalidate made %0d map-table reads, expected 1", meta_reads - reads_before
           ));
    end
    if ((last_entry.exists(
            dut_page(0)
        ) && (last_entry[dut_page(
            0
        )].mode != MODE_ZERO)) && (host_jobs != jobs_before + 1)) begin
      fail("read after invalidate did not miss the page buffer");
    end
    allow_withdraw = 1'b1;
    traffic_on = 1'b1;
  endtask

  // Both commands under traffic; the data checks of later reads cover them
  task automatic commands_under_traffic();
    longint unsigned start;
    start = cycle;
    run_command(CMD_FLUSH, 0, 0);
    $display("front: flush under traffic took %0d cycles", cycle - start);
    start = cycle;
    run_command(CMD_INVALIDATE, 0, 0);
    $display("front: invalidate under traffic took %0d cycles", cycle - start);
    flush_commands += 2;
  endtask

  int unsigned flush_commands;
  int unsigned init_writes;

  // Idle once the host is quiet and the evictions have settled
  task automatic wait_idle();
    int unsigned waited;
    waited = 0;
    while (!front_top_idle && (waited < WATCHDOG_CYCLES)) begin
      @(posedge clk);
      waited++;
    end
    if (!front_top_idle) fail("front end not idle after the host went quiet");
    $display("front: idle %0d cycles after the host went quiet", waited);
  endtask

  // Idle read misses: AR handshake to the read job at the port
  int unsigned job_latency_min;
  int unsigned job_latency_max;
  int unsigned job_latency_count;

  task automatic measure_job_latency();
    longint unsigned start;
    job_latency_min   = 1000;
    job_latency_max   = 0;
    job_latency_count = 0;
    for (int k = 0; k < 2 * PAGES; k++) begin
      expect_t entry;
      int p;
      p = k / 2;
      entry.page = p;
      entry.line = 1;
      entry.data = model_line(p, 1);
      entry.resp = 2'b00;
      entry.is_write = 1'b0;
      expect_read[0].push_back(entry);
      line_reads[p][1]++;
      s_axi_arid <= '0;
      s_axi_araddr <= A'((dut_page(p) << PAGE_OFFSET_WIDTH) | (1 << 6));
      s_axi_arvalid <= 1'b1;
      ar_pending = 1'b1;
      @(posedge clk);
      while (ar_pending) @(posedge clk);
      start = cycle - 1;
      while ((outstanding() != 0) && !front_mem_read_valid) @(posedge clk);
      if (front_mem_read_valid && (k % 2 == 1)) begin
        int unsigned latency;
        latency = int'(cycle - start);
        job_latency_count++;
        if (latency < job_latency_min) job_latency_min = latency;
        if (latency > job_latency_max) job_latency_max = latency;
      end
      wait_quiet();
    end
    $display("front: AR handshake to read job, idle map hit: %0d to %0d cycles over %0d reads",
             job_latency_min, job_latency_max, job_latency_count);
  endtask

  // A map-table stripe with bad check bytes poisons its four pages
  task automatic check_bad_map_stripe();
    int page;
    page = HOST_PAGES - 1;
    table_stripe[(page/4)%S][(page/4)/S] = {$urandom, $urandom, $urandom};
    expect_read[1].push_back('{page: 0, line: 5, data: '0, resp: 2'b10, is_write: 1'b0});
    s_axi_arid <= axi_id_t'(1);
    s_axi_araddr <= A'((page << PAGE_OFFSET_WIDTH) | (5 << 6));
    s_axi_arvalid <= 1'b1;
    ar_pending = 1'b1;
    @(posedge clk);
    while (ar_pending) @(posedge clk);
    wait_quiet();
    if (map_errors == 0) fail("no map-table error reported");
  endtask

  int unsigned map_errors;
  always @(posedge clk) begin
    if (!rst_n) begin
      map_errors <= 0;
    end else if (front_csr_map_error_valid) begin
      map_errors <= map_errors + 1;
    end
  end

  // Poison requests from the memory side
  int unsigned poison_done;
  int unsigned poison_applied;

  always @(posedge clk) begin
    if (!rst_n) begin
      mem_front_poison_valid <= 1'b0;
    end else begin
      if (mem_front_poison_valid && front_mem_poison_ready) begin
        mem_front_poison_valid <= 1'b0;
      end
      if (dut.map_haz_poison_done) begin
        poison_done++;
        if (dut.map_result.applied) poison_applied++;
      end
    end
  end

  // The frame field echoes the job's own, as the memory side does
  task automatic send_poison(input read_tag_t tag, input frame_t frame, input map_entry_t entry);
    mem_front_poison.tag <= tag;
    mem_front_poison.kind <= LZD_HOST_READ;
    mem_front_poison.frame <= frame;
    mem_front_poison.sub <= entry.sub;
    mem_front_poison.start_stripe <= entry.start_stripe;
    mem_front_poison_valid <= 1'b1;
    @(posedge clk);
    while (mem_front_poison_valid) @(posedge clk);
  endtask

  task automatic host_read(input int page, input int line, input bit poisoned);
    expect_t entry;
    entry.page = page;
    entry.line = line;
    entry.data = poisoned ? '0 : model_line(page, line);
    entry.resp = poisoned ? 2'b10 : 2'b00;
    entry.is_write = 1'b0;
    expect_read[2].push_back(entry);
    line_reads[page][line]++;
    s_axi_arid <= axi_id_t'(2);
    s_axi_araddr <= A'((dut_page(page) << PAGE_OFFSET_WIDTH) | (line << 6));
    s_axi_arvalid <= 1'b1;
    ar_pending = 1'b1;
    @(posedge clk);
    while (ar_pending) @(posedge clk);
  endtask

  task automatic host_write_line(input int page, input int line);
    expect_t entry;
    line_data_t data;
    for (int b = 0; b < LINE_BYTES; b += 4) data[8*b+:32] = $urandom;
    for (int b = 0; b < LINE_BYTES; b++) model_byte[page][line][b] = data[8*b+:8];
    entry.page = page;
    entry.line = line;
    entry.data = '0;
    entry.resp = 2'b00;
    entry.is_write = 1'b1;
    expect_write[2].push_back(entry);
    line_write[page][line] = 1'b1;
    s_axi_awid <= axi_id_t'(2);
    s_axi_awaddr <= A'((dut_page(page) << PAGE_OFFSET_WIDTH) | (line << 6));
    s_axi_awvalid <= 1'b1;
    s_axi_wdata <= data;
    s_axi_wstrb <= '1;
    s_axi_wvalid <= 1'b1;
    aw_pending = 1'b1;
    w_pending  = 1'b1;
    @(posedge clk);
    while (aw_pending || w_pending) @(posedge clk);
  endtask

  // Hold back the next host job of a page, and wait until it is held
  task automatic hold_read(input int page, input int line);
    int unsigned waited;
    hold_page = page;
    hold_next_job = 1'b1;
    host_read(page, line, 1'b1);
    waited = 0;
    while (!held_valid && (waited < WATCHDOG_CYCLES)) begin
      @(posedge clk);
      waited++;
    end
    if (!held_valid) fail($sformatf("no host job for page %0d", page));
  endtask

  task automatic release_held();
    held_line.due = cycle;
    host_lines.push_back(held_line);
    held_valid = 1'b0;
  endtask

  // Stored pages with nothing in the page buffer, so every read misses
  function automatic int stored_page(input int skip);
    for (int p = 0; p < PAGES; p++) begin
      if ((p != skip) && (p != ERROR_PAGE) && last_entry.exists(
              dut_page(p)
          ) && (last_entry[dut_page(
              p
          )].mode != MODE_ZERO) && (last_entry[dut_page(
              p
          )].mode != MODE_RAW)) begin
        return p;
      end
    end
    return -1;
  endfunction

  function automatic int stored_raw_page(input int skip, input int skip_other);
    for (int p = 0; p < PAGES; p++) begin
      if ((p != skip) && (p != skip_other) && (p != ERROR_PAGE) && last_entry.exists(
              dut_page(p)
          ) && (last_entry[dut_page(
              p
          )].mode == MODE_RAW) && !last_entry[dut_page(
              p
          )].poison) begin
        return p;
      end
    end
    return -1;
  endfunction

  function automatic int slab_of(input map_entry_t entry);
    int index;
    if (!find_slab(entry.sub, entry.start_stripe, index)) return -1;
    return index;
  endfunction

  // A failed read of a raw page on its current slab converts the page: the
  // fill meets the same fault in the read's chunk, and the eviction streams
  // that chunk's lines poisoned. ERR_POISONED counts the request once. With
  // write_line set, a whole-line write of that line of the chunk follows the
  // request, lands before the fill and must keep its line unpoisoned.
  task automatic poison_raw_page(input int skip, input int skip_other, input int write_line);
    int rawp;
    int unsigned counted_before;
    int unsigned done_before;
    int unsigned applied_before;
    int unsigned commits_before;
    map_entry_t old_entry;
    bit [LINES-1:0] expected;
    rawp = stored_raw_page(skip, skip_other);
    if (rawp < 0) begin
      fail("no stored raw page to poison");
      return;
    end
    counted_before = poisoned_count;
    done_before = poison_done;
    applied_before = poison_applied;
    commits_before = commits_applied;
    convert_page = rawp;
    convert_poisoned = '0;
    convert_streams = 0;
    convert_fill_jobs = 0;
    hold_read(rawp, 21);
    old_entry = held_entry;
    fill_fault_slab = slab_of(old_entry);
    fill_fault_chunk = 1;
    fill_fault = 1'b1;
    send_poison(held_tag, held_frame, held_entry);
    if (write_line >= 0) host_write_line(rawp, write_line);
    release_held();
    wait_quiet();
    wait_idle();
    fill_fault = 1'b0;
    expected   = '0;
    for (int l = 16; l < 32; l++) expected[l] = 1'b1;
    if (write_line >= 0) expected[write_line] = 1'b0;
    if ((poison_done != done_before + 1) || (poison_applied != applied_before + 1)) begin
      fail($sformatf(
           "poison request on a raw page: %0d done, %0d applied",
           poison_done - done_before,
           poison_applied - applied_before
           ));
    end
    if (poisoned_count != counted_before + 1) begin
      fail($sformatf(
           "raw page conversion counted %0d times in ERR_POISONED", poisoned_count - counted_before
           ));
    end
    if (convert_fill_jobs != 4) begin
      fail($sformatf("raw page conversion sent %0d fill jobs", convert_fill_jobs));
    end
    if ((convert_streams != 1) || (commits_applied != commits_before + 1)) begin
      fail($sformatf(
           "raw page conversion streamed %0d times and committed %0d times",
           convert_streams,
           commits_applied - commits_before
           ));
    end
    if (convert_poisoned != expected) begin
      fail($sformatf("raw page conversion poisoned lines %h", convert_poisoned));
    end
    if (last_entry[dut_page(rawp)].start_stripe == old_entry.start_stripe) begin
      fail("raw page conversion left the page on its failing slab");
    end
    $display("front: poison request on raw page %0d, lines %h streamed poisoned", rawp,
             convert_poisoned);
    convert_page = -1;
    if (write_line >= 0) host_read(rawp, write_line, 1'b0);
    zero_pages(rawp, 1);
    traffic_on = 1'b0;
  endtask

  task automatic poison_requests();
    int page;
    int raced;
    int unsigned jobs_before;
    int unsigned done_before;
    int unsigned applied_before;
    map_entry_t old_entry;
    traffic_on = 1'b0;
    wait_quiet();
    allow_withdraw = 1'b0;
    run_command(CMD_FLUSH, 0, 0);
    run_command(CMD_INVALIDATE, 0, 0);
    page  = stored_page(-1);
    raced = stored_page(page);
    if ((page < 0) || (raced < 0)) begin
      fail("no two stored compressed pages to poison");
      return;
    end

    // A failed read of the current slab poisons the page
    done_before = poison_done;
    applied_before = poison_applied;
    hold_read(page, 4);
    send_poison(held_tag, held_frame, held_entry);
    release_held();
    wait_quiet();
    wait_idle();
    jobs_before = host_jobs;
    host_read(page, 4, 1'b1);
    host_read(page, 40, 1'b1);
    wait_quiet();
    if (host_jobs != jobs_before) fail("read of a poisoned page sent a job");
    if ((poison_done != done_before + 1) || (poison_applied != applied_before + 1)) begin
      fail($sformatf(
           "poison request on the current slab: %0d done, %0d applied",
           poison_done - done_before,
           poison_applied - applied_before
           ));
    end
    $display("front: poison request on the current slab of page %0d applied", page);

    // A late request of a read that has been answered, whose tag may
    // already belong to a newer read, is dropped
    done_before = poison_done;
    send_poison(held_tag, held_frame, held_entry);
    send_poison(held_tag, held_frame + 1'b1, held_entry);
    wait_quiet();
    wait_idle();
    if (poison_done != done_before) begin
      fail($sformatf("%0d late poison requests reached the map", poison_done - done_before));
    end

    // The read fails on the old slab after a commit has moved the page, so
    // its poison request must leave the new entry alone
    done_before = poison_done;
    applied_before = poison_applied;
    hold_read(raced, 2);
    old_entry = held_entry;
    host_write_line(raced, 9);
    wait_quiet_writes();
    run_command(CMD_FLUSH, 0, 0);
    if (last_entry[dut_page(raced)].start_stripe == old_entry.start_stripe) begin
      fail("flush did not move the raced page to a new slab");
    end
    send_poison(held_tag, held_frame, old_entry);
    release_held();
    wait_quiet();
    run_command(CMD_INVALIDATE, 0, 0);
    jobs_before = host_jobs;
    host_read(raced, 2, 1'b0);
    host_read(raced, 9, 1'b0);
    wait_quiet();
    if (host_jobs != jobs_before + 2) fail("reads of the raced page did not miss");
    if ((poison_done != done_before + 1) || (poison_applied != applied_before)) begin
      fail($sformatf(
           "poison request on an old slab: %0d done, %0d applied",
           poison_done - done_before,
           poison_applied - applied_before
           ));
    end
    $display("front: poison request on the old slab of page %0d left the new entry alone", raced);

    poison_raw_page(page, raced, -1);
    poison_raw_page(page, raced, 17);

    allow_withdraw = 1'b1;
    zero_pages(page, 1);
    traffic_on = 1'b0;
  endtask

  // Writes only: a held read stays outstanding
  task automatic wait_quiet_writes();
    int unsigned waited;
    waited = 0;
    while (aw_pending || w_pending || (expect_write[2].size() != 0)) begin
      @(posedge clk);
      waited++;
      if (silent_cycles(waited) > WATCHDOG_CYCLES) begin
        stall_abort("writes did not drain");
      end
    end
  endtask

  task automatic report();
    int unsigned misses;
    misses = 0;
    for (int m = 0; m < 8; m++) misses += stat_reads[m];
    $display("front: reads %0d (misses %0d: zero %0d raw %0d lz4-4k %0d lz4-1k %0d defl-1k %0d)",
             reads_done, misses, stat_reads[0], stat_reads[1], stat_reads[2], stat_reads[3],
             stat_reads[5]);
    $display("front: writes %0d, DECERR before init %0d, SLVERR of failed lines %0d", writes_done,
             decerr_seen, slverr_seen);
    $display("front: commits %0d (zero pages %0d), withdraws %0d, frees %0d", commits,
             zero_commits, withdraws, frees);
    $display("front: host jobs %0d, fill jobs %0d, map-table reads %0d, writes %0d", host_jobs,
             fill_jobs, meta_reads, meta_writes);
    $display(
        "front: entry statistics events %0d since the last reset (commits %0d, zero steps %0d)",
        stat_entries, commits_applied, zero_steps);
    $display("front: longest drain %0d cycles, stream stall cycles %0d", drain_longest,
             stream_stall_cycles);
  endtask

  initial begin
    errors = 0;
    convert_page = -1;
    fill_fault = 1'b0;
    poisoned_count = 0;
    poison_done = 0;
    poison_applied = 0;
    slverr_seen = 0;
    stat_entries = 0;
    zero_steps = 0;
    commits_applied = 0;
    cycle = 0;
    last_progress = 0;
    traffic_on = 1'b0;
    init_done = 1'b0;
    allow_withdraw = 1'b1;
    flush_commands = 0;
    drain_longest = 0;
    stream_stall_cycles = 0;
    stream_stalls = $test$plusargs("stream_stalls");
    request_rate = 30;
    rst_n = 1'b0;
    csr_cfg = '0;
    csr_cfg.host_pages = reg_t'(HOST_PAGES);
    csr_cfg.open_pages = '0;
    csr_cfg.free_frame_low = 16'd2;
    csr_cfg.seg_log2 = 2'd2;
    csr_front_host_open = 1'b0;
    csr_cmd_valid = 1'b0;
    csr_cmd = '0;
    reset_models();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // Requests before the first init get DECERR
    bring_up();
    traffic_on = 1'b1;
    repeat (300) @(posedge clk);
    traffic_on = 1'b0;
    wait_quiet();
    if (decerr_seen == 0) fail("no DECERR before init");

    // Init, then traffic that evicts, fills and reads back
    init_and_check();
    last_progress <= cycle;
    traffic_on = 1'b1;
    repeat (TRAFFIC_CYCLES / 2) @(posedge clk);
    zero_pages(3, 4);
    zero_range_around(8);
    repeat (TRAFFIC_CYCLES / 4) @(posedge clk);
    flush_and_invalidate();
    repeat (TRAFFIC_CYCLES / 8) @(posedge clk);
    commands_under_traffic();
    repeat (TRAFFIC_CYCLES / 8) @(posedge clk);
    traffic_on = 1'b0;
    wait_quiet();
    sweep_reads();
    wait_idle();
    measure_job_latency();
    check_bad_map_stripe();
    poison_requests();

    // Init again over dirty frames and dirty map lines, which it discards.
    // It is started with writes still waiting for frames, which must drain
    // before the init can start.
    traffic_on = 1'b1;
    repeat (3000) @(posedge clk);
    traffic_on = 1'b0;
    while (ar_pending || aw_pending || w_pending) @(posedge clk);
    init_writes = 0;
    for (int id = 0; id < IDS; id++) init_writes += expect_write[id].size();
    $display("front: init started with %0d writes outstanding and %0d frames free", init_writes,
             front_csr_free_frames);
    if (init_writes == 0) fail("no write outstanding when init started");
    init_and_check();
    wait_quiet();
    clear_host_model();
    last_progress <= cycle;
    traffic_on = 1'b1;
    repeat (TRAFFIC_CYCLES / 8) @(posedge clk);
    traffic_on = 1'b0;
    wait_quiet();
    sweep_reads();

    // Reset in mid-traffic, then init again
    traffic_on = 1'b1;
    repeat (2000) @(posedge clk);
    traffic_on = 1'b0;
    rst_n <= 1'b0;
    csr_front_host_open <= 1'b0;
    csr_cfg.open_pages <= '0;
    init_done = 1'b0;
    repeat (3) @(posedge clk);
    reset_models();
    stat_entries = 0;
    commits_applied = 0;
    zero_steps = 0;
    rst_n <= 1'b1;
    bring_up();
    init_and_check();
    last_progress <= cycle;
    traffic_on = 1'b1;
    repeat (TRAFFIC_CYCLES / 4) @(posedge clk);
    traffic_on = 1'b0;
    wait_quiet();
    sweep_reads();

    wait_idle();
    for (int e = 0; e < 16; e++) begin
      if (readers[e] != 0) fail($sformatf("epoch %0d keeps %0d readers", e, readers[e]));
    end
    report();
    if (slverr_seen == 0) fail("no failed decoded line reached the host");
    if (stat_entries != commits_applied + zero_steps) begin
      fail($sformatf(
           "%0d entry statistics events for %0d commits and %0d zero-range steps",
           stat_entries,
           commits_applied,
           zero_steps
           ));
    end
    if (errors == 0) begin
      $display("PASS: tb_front");
    end else begin
      $display("FAIL: tb_front (%0d errors)", errors);
    end
    $finish;
  end

endmodule
