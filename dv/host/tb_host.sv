// Host front-end test: random AXI4 traffic against a behavioural hazard table
module tb_host;
  import rga_pkg::*;
  import rga_host_pkg::*;

  localparam rga_cfg_t CFG = CFG_REDUCED;
  localparam int unsigned ADDR_WIDTH = CFG.host_addr_width;
  localparam int unsigned PAGES = 1 << CFG.page_width;
  localparam int unsigned OPEN_PAGES = PAGES - PAGES / 8;
  localparam longint WATCHDOG_CYCLES = 600000;
  localparam int unsigned READ_LIMIT = 256;
  localparam int unsigned WRITE_LIMIT = 128;
  localparam int unsigned ACCEPT_BOUND = 16;

  logic clk;
  logic rst_n;
  logic top_host_open;
  capacity_t csr_host_open_pages;
  axi_id_t s_axi_awid;
  logic [ADDR_WIDTH-1:0] s_axi_awaddr;
  axi_len_t s_axi_awlen;
  logic [2:0] s_axi_awsize;
  logic [1:0] s_axi_awburst;
  logic s_axi_awlock;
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
  axi_len_t s_axi_arlen;
  logic [2:0] s_axi_arsize;
  logic [1:0] s_axi_arburst;
  logic s_axi_arlock;
  logic s_axi_arvalid;
  logic s_axi_arready;
  axi_id_t s_axi_rid;
  line_data_t s_axi_rdata;
  logic [1:0] s_axi_rresp;
  logic s_axi_rlast;
  logic s_axi_rvalid;
  logic s_axi_rready;
  logic host_haz_read_valid;
  logic haz_host_read_ready;
  host_read_req_t host_haz_read;
  logic host_haz_write_valid;
  logic haz_host_write_ready;
  host_write_req_t host_haz_write;
  logic haz_host_frame_valid;
  host_read_frame_t haz_host_frame;
  logic haz_host_resolve_valid;
  read_tag_t haz_host_resolve_tag;
  logic dec_host_line_valid;
  dec_line_t dec_host_line;
  logic pbuf_host_wbuf_read;
  write_tag_t pbuf_host_wbuf_tag;
  line_data_t host_pbuf_wbuf_data;
  logic pbuf_host_done_valid;
  host_write_done_t pbuf_host_done;
  logic host_top_busy;

  rga_host_axi #(
      .CFG(CFG)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .top_host_open(top_host_open),
      .csr_host_open_pages(csr_host_open_pages),
      .s_axi_awid(s_axi_awid),
      .s_axi_awaddr(s_axi_awaddr),
      .s_axi_awlen(s_axi_awlen),
      .s_axi_awsize(s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awlock(s_axi_awlock),
      .s_axi_awcache(4'd0),
      .s_axi_awprot(3'd0),
      .s_axi_awqos(4'd0),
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
      .host_haz_read_valid(host_haz_read_valid),
      .haz_host_read_ready(haz_host_read_ready),
      .host_haz_read(host_haz_read),
      .host_haz_write_valid(host_haz_write_valid),
      .haz_host_write_ready(haz_host_write_ready),
      .host_haz_write(host_haz_write),
      .haz_host_frame_valid(haz_host_frame_valid),
      .haz_host_frame(haz_host_frame),
      .haz_host_resolve_valid(haz_host_resolve_valid),
      .haz_host_resolve_tag(haz_host_resolve_tag),
      .dec_host_line_valid(dec_host_line_valid),
      .dec_host_line(dec_host_line),
      .pbuf_host_wbuf_read(pbuf_host_wbuf_read),
      .pbuf_host_wbuf_tag(pbuf_host_wbuf_tag),
      .host_pbuf_wbuf_data(host_pbuf_wbuf_data),
      .pbuf_host_done_valid(pbuf_host_done_valid),
      .pbuf_host_done(pbuf_host_done),
      .host_top_busy(host_top_busy)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  longint cycles;
  int unsigned errors;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog expired at cycle %0d", cycles);
      $fatal(1);
    end
  end

  function automatic void fail(input string message);
    $display("FAIL [%0d]: %s", cycles, message);
    errors++;
  endfunction

  function automatic line_data_t random_line();
    line_data_t value;
    for (int i = 0; i < LINE_BITS / 32; i++) value[32*i+:32] = $urandom;
    return value;
  endfunction

  function automatic line_mask_t random_mask();
    int unsigned pick = $urandom_range(9);
    if (pick == 0) return '0;
    if (pick == 1) return '1;
    return {$urandom, $urandom};
  endfunction

  // ---------------------------------------------------------------------
  // Request records
  // ---------------------------------------------------------------------
  typedef enum int {
    KIND_LEGAL,
    KIND_MALFORMED,
    KIND_BEYOND
  } kind_e;

  class read_rec;
    int unsigned serial;
    axi_id_t id;
    logic [ADDR_WIDTH-1:0] addr;
    axi_len_t len;
    logic [2:0] size;
    logic [1:0] burst;
    kind_e kind;
    longint ar_cycle;
    bit resolved;
    longint resolved_cycle;
    bit frame_final;
    bit resolve_in;
    line_data_t data;
    logic [1:0] resp;
    int unsigned beats;
    read_tag_t tag;
  endclass

  class write_rec;
    int unsigned serial;
    axi_id_t id;
    logic [ADDR_WIDTH-1:0] addr;
    axi_len_t len;
    logic [2:0] size;
    logic [1:0] burst;
    kind_e kind;
    line_data_t data;
    line_mask_t strb;
    int unsigned w_beats;
    bit aw_in;
    bit w_started;
    bit w_in;
    longint join_cycle;
    bit merged;
    logic [1:0] resp;
    write_tag_t tag;
  endclass

  // Traffic shape, changed by the test phases
  int unsigned ar_percent;
  int unsigned write_percent;
  int unsigned aw_percent;
  int unsigned w_percent;
  int unsigned r_ready_percent;
  int unsigned b_ready_percent;
  int unsigned haz_ready_percent;
  int unsigned error_percent;
  int unsigned min_delay;
  int unsigned max_delay;
  int unsigned id_span;
  int unsigned open_pages;
  bit traffic_on;
  bit hits_only;

  // Master side state
  read_rec ar_current;
  write_rec aw_current;
  write_rec w_current;
  int unsigned w_beat;
  write_rec w_queue[$];
  write_rec aw_queue[$];
  int unsigned serial_next;
  read_rec reads_by_id[axi_id_t][$];
  write_rec writes_by_id[axi_id_t][$];
  read_rec read_haz_expect[$];
  write_rec write_haz_expect[$];
  write_rec writes_started[$];
  int unsigned reads_outstanding;
  int unsigned writes_outstanding;
  int unsigned max_reads_outstanding;
  int unsigned max_writes_outstanding;
  int unsigned r_beats_in_flight;

  // Statistics
  int unsigned reads_done;
  int unsigned writes_done;
  int unsigned reads_by_kind[3];
  int unsigned writes_by_kind[3];
  int unsigned w_before_aw;
  int unsigned limit_waits;
  int unsigned min_request_latency = 1000;
  int unsigned min_response_latency = 1000;

  function automatic logic [ADDR_WIDTH-1:0] random_addr(
      output kind_e kind, output axi_len_t len, output logic [2:0] size, output logic [1:0] burst);
    logic [ADDR_WIDTH-1:0] addr;
    int unsigned pick = $urandom_range(99);
    int unsigned page;
    page = (pick < 10) ? $urandom_range(OPEN_PAGES, PAGES - 1) : $urandom_range(0, OPEN_PAGES - 1);
    if (hits_only) page = $urandom_range(0, OPEN_PAGES - 1);
    addr  = ADDR_WIDTH'({page, 6'($urandom), 6'd0});
    len   = 0;
    size  = 3'd6;
    burst = 2'($urandom_range(2));
    if (!hits_only && $urandom_range(99) < error_percent) begin
      case ($urandom_range(
          3
      ))
        0: len = axi_len_t'($urandom_range(1, 7));
        1: size = 3'($urandom_range(0, 5));
        2: burst = 2'b11;
        default: addr[5:0] = 6'($urandom_range(1, 63));
      endcase
    end
    if (len != 0 || size != 6 || burst == 2'b11 || addr[5:0] != 0) kind = KIND_MALFORMED;
    else if (page >= open_pages) kind = KIND_BEYOND;
    else kind = KIND_LEGAL;
    return addr;
  endfunction

  function automatic axi_id_t random_id();
    return axi_id_t'($urandom_range(0, id_span - 1));
  endfunction

  function automatic read_rec new_read();
    read_rec rec = new();
    rec.serial = serial_next++;
    rec.id = random_id();
    rec.addr = random_addr(rec.kind, rec.len, rec.size, rec.burst);
    rec.resolved = 0;
    rec.beats = 0;
    if (rec.kind != KIND_LEGAL) begin
      rec.resolved = 1;
      rec.data = '0;
      rec.resp = (rec.kind == KIND_MALFORMED) ? RESP_SLVERR : RESP_DECERR;
    end
    return rec;
  endfunction

  function automatic write_rec new_write();
    write_rec rec = new();
    rec.serial = serial_next++;
    rec.id = random_id();
    rec.addr = random_addr(rec.kind, rec.len, rec.size, rec.burst);
    rec.data = random_line();
    rec.strb = random_mask();
    rec.w_beats = int'(rec.len) + 1;
    rec.resp = (rec.kind == KIND_MALFORMED) ? RESP_SLVERR :
        ((rec.kind == KIND_BEYOND) ? RESP_DECERR : RESP_OKAY);
    return rec;
  endfunction

  // ---------------------------------------------------------------------
  // Behavioural hazard table, page buffer and decoders
  // ---------------------------------------------------------------------
  typedef struct {
    longint due;
    read_tag_t tag;
    line_data_t data;
    line_mask_t mask;
    bit done;
    bit error;
  } frame_event_t;

  typedef struct {
    longint due;
    read_tag_t tag;
    line_data_t data;
    bit error;
  } line_event_t;

  typedef struct {
    longint due;
    write_tag_t tag;
  } write_event_t;

  typedef struct {
    longint due;
    read_tag_t tag;
  } resolve_event_t;

  frame_event_t frame_events[$];
  line_event_t line_events[$];
  line_event_t line_after_frame[read_tag_t];
  write_event_t wbuf_events[$];
  write_event_t done_events[$];
  resolve_event_t resolve_events[$];
  bit resolve_wait[READ_TRACKERS];
  int unsigned frames_before_resolve;
  write_rec write_by_tag[WRITE_TRACKERS];
  read_rec read_by_tag[READ_TRACKERS];
  bit wbuf_check_pending;
  write_tag_t wbuf_check_tag;

  function automatic longint delay();
    return cycles + longint'($urandom_range(min_delay, max_delay));
  endfunction

  // The map result of a read may come long after its frame, as after a
  // map-cache miss
  int unsigned late_resolve_percent;

  function automatic longint resolve_due();
    if ($urandom_range(99) < late_resolve_percent)
      return cycles + longint'($urandom_range(max_delay, 4 * max_delay + 20));
    return delay();
  endfunction

  // Decide how a read resolves and what it must return
  function automatic void plan_read(input read_rec rec, input read_tag_t tag);
    frame_event_t frame;
    line_event_t  line;
    int unsigned  pick = $urandom_range(99);
    frame.due   = delay();
    frame.tag   = tag;
    frame.data  = random_line();
    frame.mask  = random_mask();
    frame.done  = 0;
    frame.error = 0;
    if (hits_only || pick < 20) begin
      frame.mask = '1;
      frame.done = 1;
    end else if (pick < 30) begin
      frame.done = 1;
    end else if (pick < 30 + error_percent / 2) begin
      frame.error = 1;
    end
    rec.resp = RESP_OKAY;
    if (frame.error) begin
      rec.resp = RESP_SLVERR;
      rec.data = '0;
    end else if (frame.done) begin
      for (int b = 0; b < LINE_BYTES; b++)
      rec.data[8*b+:8] = frame.mask[b] ? frame.data[8*b+:8] : 8'd0;
    end else begin
      line.due = 0;
      line.tag = tag;
      line.data = random_line();
      line.error = ($urandom_range(99) < error_percent / 2);
      line_after_frame[tag] = line;
      if (line.error) begin
        rec.resp = RESP_SLVERR;
        rec.data = '0;
      end else begin
        for (int b = 0; b < LINE_BYTES; b++)
        rec.data[8*b+:8] = frame.mask[b] ? frame.data[8*b+:8] : line.data[8*b+:8];
      end
    end
    frame_events.push_back(frame);
    resolve_events.push_back('{due: resolve_due(), tag: tag});
  endfunction

  // Completion ports, at most one event each per cycle
  always @(negedge clk) begin
    haz_host_frame_valid <= 0;
    haz_host_resolve_valid <= 0;
    dec_host_line_valid <= 0;
    pbuf_host_wbuf_read <= 0;
    pbuf_host_done_valid <= 0;
    haz_host_read_ready <= ($urandom_range(99) < haz_ready_percent);
    haz_host_write_ready <= ($urandom_range(99) < haz_ready_percent);
    if (rst_n) begin
      foreach (frame_events[i]) begin
        if (frame_events[i].due <= cycles) begin
          haz_host_frame_valid <= 1;
          haz_host_frame.tag   <= frame_events[i].tag;
          haz_host_frame.data  <= frame_events[i].data;
          haz_host_frame.mask  <= frame_events[i].mask;
          haz_host_frame.done  <= frame_events[i].done;
          haz_host_frame.error <= frame_events[i].error;
          if (line_after_frame.exists(frame_events[i].tag)) begin
            line_event_t line;
            line = line_after_frame[frame_events[i].tag];
            line.due = cycles + 1 + longint'($urandom_range(min_delay, max_delay));
            line_events.push_back(line);
            line_after_frame.delete(frame_events[i].tag);
          end
          frame_events.delete(i);
          break;
        end
      end
      foreach (resolve_events[i]) begin
        if (resolve_events[i].due <= cycles) begin
          haz_host_resolve_valid <= 1;
          haz_host_resolve_tag   <= resolve_events[i].tag;
          resolve_events.delete(i);
          break;
        end
      end
      // A decoded line needs its read's resolution first, as at the top level
      foreach (line_events[i]) begin
        if (line_events[i].due <= cycles && !resolve_wait[line_events[i].tag]) begin
          dec_host_line_valid <= 1;
          dec_host_line.tag   <= line_events[i].tag;
          dec_host_line.line  <= line_t'($urandom);
          dec_host_line.data  <= line_events[i].data;
          dec_host_line.error <= line_events[i].error;
          line_events.delete(i);
          break;
        end
      end
      foreach (wbuf_events[i]) begin
        if (wbuf_events[i].due <= cycles) begin
          pbuf_host_wbuf_read <= 1;
          pbuf_host_wbuf_tag  <= wbuf_events[i].tag;
          wbuf_events.delete(i);
          break;
        end
      end
      foreach (done_events[i]) begin
        if (done_events[i].due <= cycles) begin
          pbuf_host_done_valid <= 1;
          pbuf_host_done.tag   <= done_events[i].tag;
          pbuf_host_done.resp  <= RESP_OKAY;
          done_events.delete(i);
          break;
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Master drivers
  // ---------------------------------------------------------------------
  bit ar_taken;
  bit aw_taken;
  bit w_taken;
  int unsigned ar_wait;
  int unsigned aw_wait;
  int unsigned w_wait;

  always @(negedge clk) begin
    if (!rst_n) begin
      s_axi_arvalid <= 0;
      s_axi_awvalid <= 0;
      s_axi_wvalid  <= 0;
      ar_current = null;
      aw_current = null;
      w_current  = null;
      w_queue.delete();
      aw_queue.delete();
      w_beat = 0;
    end else begin
      // AR
      if (ar_taken) ar_current = null;
      if (ar_current == null && traffic_on && $urandom_range(99) < ar_percent) begin
        ar_current = new_read();
      end
      s_axi_arvalid <= (ar_current != null);
      if (ar_current != null) begin
        s_axi_arid <= ar_current.id;
        s_axi_araddr <= ar_current.addr;
        s_axi_arlen <= ar_current.len;
        s_axi_arsize <= ar_current.size;
        s_axi_arburst <= ar_current.burst;
        s_axi_arlock <= 1'($urandom);
      end

      // Writes are queued for the AW and W drivers, which run independently
      if (traffic_on && aw_queue.size() < 8 && w_queue.size() < 8 && $urandom_range(
              99
          ) < write_percent) begin
        write_rec rec;
        rec = new_write();
        aw_queue.push_back(rec);
        w_queue.push_back(rec);
      end
      if (aw_taken) aw_current = null;
      if (aw_current == null && aw_queue.size() != 0 && $urandom_range(99) < aw_percent) begin
        aw_current = aw_queue.pop_front();
      end
      s_axi_awvalid <= (aw_current != null);
      if (aw_current != null) begin
        s_axi_awid <= aw_current.id;
        s_axi_awaddr <= aw_current.addr;
        s_axi_awlen <= aw_current.len;
        s_axi_awsize <= aw_current.size;
        s_axi_awburst <= aw_current.burst;
        s_axi_awlock <= 1'($urandom);
      end

      // W runs ahead of AW when its queue allows
      if (w_taken) begin
        w_beat++;
        if (w_beat == w_current.w_beats) begin
          w_current = null;
          w_beat = 0;
        end
      end
      if (w_current == null && w_queue.size() != 0 && $urandom_range(99) < w_percent) begin
        w_current = w_queue.pop_front();
        w_beat = 0;
      end
      s_axi_wvalid <= (w_current != null);
      if (w_current != null) begin
        s_axi_wdata <= (w_beat == 0) ? w_current.data : random_line();
        s_axi_wstrb <= (w_beat == 0) ? w_current.strb : random_mask();
        s_axi_wlast <= (w_beat + 1 == w_current.w_beats);
      end
      s_axi_rready <= ($urandom_range(99) < r_ready_percent);
      s_axi_bready <= ($urandom_range(99) < b_ready_percent);
    end
  end

  // ---------------------------------------------------------------------
  // Monitors and scoreboard at the clock edge
  // ---------------------------------------------------------------------
  bit open_before;
  longint oldest_write_ready_wait;
  int unsigned ar_stall;
  int unsigned aw_only;
  int unsigned w_only;

  always @(posedge clk) begin
    ar_taken = 0;
    aw_taken = 0;
    w_taken  = 0;
    if (rst_n) begin
      // READY stays low until the port has been open for a cycle, except for
      // the partner of a write that is half in and the rest of a W burst
      if (!open_before && s_axi_arready) fail("ARREADY high while the host port is closed");
      if (!open_before && s_axi_awready && w_only == 0)
        fail("AWREADY high while the host port is closed and no W waits for its AW");
      if (!open_before && s_axi_wready && aw_only == 0 && !(w_current != null && w_beat != 0))
        fail("WREADY high while the host port is closed and no AW waits for its W");

      // AR
      if (s_axi_arvalid && s_axi_arready) begin
        ar_taken = 1;
        ar_current.ar_cycle = cycles;
        reads_by_id[ar_current.id].push_back(ar_current);
        if (ar_current.kind == KIND_LEGAL) read_haz_expect.push_back(ar_current);
        reads_by_kind[ar_current.kind]++;
        reads_outstanding++;
        if (reads_outstanding > READ_LIMIT) fail("more than 256 reads outstanding");
      end
      if (reads_outstanding > max_reads_outstanding) max_reads_outstanding = reads_outstanding;

      // A valid AR below the limit is taken within the bound while the hazard table takes reads
      if (s_axi_arvalid && !s_axi_arready && reads_outstanding < READ_LIMIT && open_before &&
          haz_ready_percent == 100)
        ar_stall++;
      else ar_stall = 0;
      if (ar_stall > ACCEPT_BOUND) fail("AR below the limit not accepted within 16 cycles");

      // AW and W, paired in order
      if (s_axi_awvalid && s_axi_awready) begin
        aw_taken = 1;
        if (!aw_current.w_started) begin
          if (writes_outstanding >= WRITE_LIMIT) fail("AW taken at the write limit without its W");
          writes_outstanding++;
          aw_only++;
        end else begin
          w_before_aw++;
          w_only--;
        end
        aw_current.aw_in = 1;
        writes_by_id[aw_current.id].push_back(aw_current);
        writes_by_kind[aw_current.kind]++;
        if (aw_current.kind == KIND_LEGAL) write_haz_expect.push_back(aw_current);
        if (aw_current.w_in) aw_current.join_cycle = cycles;
      end
      if (s_axi_wvalid && s_axi_wready) begin
        w_taken = 1;
        if (w_beat == 0) begin
          if (!w_current.aw_in) begin
            if (writes_outstanding >= WRITE_LIMIT)
              fail("W taken at the write limit without its AW");
            writes_outstanding++;
            w_only++;
          end else begin
            aw_only--;
          end
          w_current.w_started = 1;
        end
        if (s_axi_wlast != (w_beat + 1 == w_current.w_beats)) fail("driver WLAST mismatch");
        if (s_axi_wlast) begin
          w_current.w_in = 1;
          if (w_current.aw_in) w_current.join_cycle = cycles;
        end
      end
      if (writes_outstanding > WRITE_LIMIT) fail("more than 128 writes outstanding");
      if (writes_outstanding > max_writes_outstanding) max_writes_outstanding = writes_outstanding;
      if (writes_outstanding == WRITE_LIMIT) limit_waits++;

      // Reads reach the hazard table in AR order
      if (host_haz_read_valid && haz_host_read_ready) begin
        read_rec rec;
        if (read_haz_expect.size() == 0) begin
          fail("hazard read request with no legal read waiting");
        end else begin
          rec = read_haz_expect.pop_front();
          if (cycles - rec.ar_cycle < min_request_latency)
            min_request_latency = int'(cycles - rec.ar_cycle);
          if (host_haz_read.page != page_t'(rec.addr[ADDR_WIDTH-1:12]) ||
              host_haz_read.line != rec.addr[11:6])
            fail($sformatf("hazard read for serial %0d names the wrong line", rec.serial));
          if (read_by_tag[host_haz_read.tag] != null)
            fail($sformatf("read tag %0d is still in use", host_haz_read.tag));
          if (resolve_wait[host_haz_read.tag])
            fail($sformatf("read tag %0d placed again before its resolution", host_haz_read.tag));
          resolve_wait[host_haz_read.tag] = 1;
          read_by_tag[host_haz_read.tag] = rec;
          rec.tag = host_haz_read.tag;
          plan_read(rec, host_haz_read.tag);
        end
      end

      // Writes reach it in AW order and never ahead of a read accepted before their join
      if (host_haz_write_valid && haz_host_write_ready) begin
        write_rec rec;
        if (write_haz_expect.size() == 0) begin
          fail("hazard write request with no legal write waiting");
        end else begin
          rec = write_haz_expect.pop_front();
          if (!rec.aw_in || !rec.w_in) fail("write sent before both halves were in");
          if (host_haz_write.page != page_t'(rec.addr[ADDR_WIDTH-1:12]) ||
              host_haz_write.line != rec.addr[11:6] || host_haz_write.strb != rec.strb)
            fail($sformatf("hazard write for serial %0d differs", rec.serial));
          if (read_haz_expect.size() != 0 && read_haz_expect[0].ar_cycle <= rec.join_cycle)
            fail($sformatf(
                 "write serial %0d passed read serial %0d accepted before it",
                 rec.serial,
                 read_haz_expect[0].serial
                 ));
          if (write_by_tag[host_haz_write.tag] != null)
            fail($sformatf("write tag %0d is still in use", host_haz_write.tag));
          write_by_tag[host_haz_write.tag] = rec;
          rec.tag = host_haz_write.tag;
          wbuf_events.push_back('{due: delay(), tag: host_haz_write.tag});
        end
      end

      // Write buffer contents, one cycle after the read port is used
      if (wbuf_check_pending) begin
        write_rec rec;
        rec = write_by_tag[wbuf_check_tag];
        if (rec == null) fail("write buffer read of an unused tag");
        else if (host_pbuf_wbuf_data !== rec.data)
          fail($sformatf("write buffer data of serial %0d differs", rec.serial));
        else done_events.push_back('{due: delay(), tag: wbuf_check_tag});
      end
      wbuf_check_pending = pbuf_host_wbuf_read;
      wbuf_check_tag = pbuf_host_wbuf_tag;
      if (pbuf_host_done_valid) begin
        if (write_by_tag[pbuf_host_done.tag] != null) write_by_tag[pbuf_host_done.tag].merged = 1;
        write_by_tag[pbuf_host_done.tag] = null;
      end
      // A read answered by its frame completes at the later of the frame and
      // the resolution
      if (haz_host_resolve_valid) begin
        read_rec rec;
        rec = read_by_tag[haz_host_resolve_tag];
        if (!resolve_wait[haz_host_resolve_tag] || rec == null) begin
          fail($sformatf(
               "resolution of read tag %0d, which is not waiting for one", haz_host_resolve_tag));
        end else begin
          rec.resolve_in = 1;
          if (rec.frame_final) begin
            rec.resolved = 1;
            rec.resolved_cycle = cycles;
            read_by_tag[haz_host_resolve_tag] = null;
          end
        end
        resolve_wait[haz_host_resolve_tag] = 0;
      end
      if (haz_host_frame_valid && (haz_host_frame.done || haz_host_frame.error)) begin
        read_rec rec;
        rec = read_by_tag[haz_host_frame.tag];
        if (rec != null) begin
          rec.frame_final = 1;
          if (!rec.resolve_in) frames_before_resolve++;
          if (rec.resolve_in) begin
            rec.resolved = 1;
            rec.resolved_cycle = cycles;
            read_by_tag[haz_host_frame.tag] = null;
          end
        end
      end
      if (dec_host_line_valid) begin
        if (read_by_tag[dec_host_line.tag] != null) begin
          read_by_tag[dec_host_line.tag].resolved = 1;
          read_by_tag[dec_host_line.tag].resolved_cycle = cycles;
        end
        read_by_tag[dec_host_line.tag] = null;
      end

      // R in order per ID, with the planned data
      if (s_axi_rvalid && s_axi_rready) begin
        r_beats_in_flight++;
        if (!reads_by_id.exists(s_axi_rid) || reads_by_id[s_axi_rid].size() == 0) begin
          fail($sformatf("R with ID %0d and no read outstanding", s_axi_rid));
        end else begin
          read_rec rec;
          bit last_expected;
          rec = reads_by_id[s_axi_rid][0];
          last_expected = (rec.beats == int'(rec.len));
          if (!rec.resolved) fail($sformatf("R for serial %0d before it resolved", rec.serial));
          if (s_axi_rresp != rec.resp || s_axi_rdata !== rec.data)
            fail($sformatf(
                 "R for serial %0d ID %0d: resp %0d, expected %0d%s",
                 rec.serial,
                 s_axi_rid,
                 s_axi_rresp,
                 rec.resp,
                 (s_axi_rdata !== rec.data) ? ", data differs" : ""
                 ));
          if (s_axi_rlast != last_expected)
            fail($sformatf("RLAST wrong for serial %0d", rec.serial));
          if (rec.kind == KIND_LEGAL && rec.beats == 0 &&
              cycles - rec.resolved_cycle < min_response_latency)
            min_response_latency = int'(cycles - rec.resolved_cycle);
          rec.beats++;
          if (s_axi_rlast) begin
            void'(reads_by_id[s_axi_rid].pop_front());
            reads_outstanding--;
            reads_done++;
          end
        end
      end

      // B in order per ID
      if (s_axi_bvalid && s_axi_bready) begin
        if (!writes_by_id.exists(s_axi_bid) || writes_by_id[s_axi_bid].size() == 0) begin
          fail($sformatf("B with ID %0d and no write outstanding", s_axi_bid));
        end else begin
          write_rec rec;
          rec = writes_by_id[s_axi_bid].pop_front();
          if (!rec.w_in) fail($sformatf("B for serial %0d before its W was in", rec.serial));
          if (rec.kind == KIND_LEGAL && !rec.merged)
            fail($sformatf("B for serial %0d before it merged", rec.serial));
          if (s_axi_bresp != rec.resp)
            fail($sformatf(
                 "B for serial %0d: resp %0d, expected %0d", rec.serial, s_axi_bresp, rec.resp));
          writes_outstanding--;
          writes_done++;
        end
      end
    end
    open_before = top_host_open && rst_n;
  end

  // ---------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------
  function automatic void clear_model();
    reads_by_id.delete();
    writes_by_id.delete();
    read_haz_expect.delete();
    write_haz_expect.delete();
    frame_events.delete();
    line_events.delete();
    line_after_frame.delete();
    wbuf_events.delete();
    done_events.delete();
    resolve_events.delete();
    for (int t = 0; t < READ_TRACKERS; t++) begin
      read_by_tag[t]  = null;
      resolve_wait[t] = 0;
    end
    for (int t = 0; t < WRITE_TRACKERS; t++) write_by_tag[t] = null;
    wbuf_check_pending = 0;
    reads_outstanding = 0;
    writes_outstanding = 0;
    aw_only = 0;
    w_only = 0;
  endfunction

  task automatic drain(input int unsigned limit);
    int unsigned waited = 0;
    traffic_on = 0;
    r_ready_percent = 100;
    b_ready_percent = 100;
    haz_ready_percent = 100;
    aw_percent = 100;
    w_percent = 100;
    while ((reads_outstanding != 0 || writes_outstanding != 0 || w_queue.size() != 0 ||
            aw_queue.size() != 0 ||
            w_current != null || aw_current != null || ar_current != null) && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    if (reads_outstanding != 0 || writes_outstanding != 0)
      fail($sformatf(
           "%0d reads and %0d writes never completed", reads_outstanding, writes_outstanding));
    repeat (4) @(negedge clk);
    if (host_top_busy) fail("front end busy after draining");
  endtask

  task automatic run_phase(input int unsigned length);
    traffic_on = 1;
    repeat (length) @(negedge clk);
  endtask

  task automatic set_shape(input int unsigned ar, input int unsigned aw, input int unsigned w,
                           input int unsigned ready, input int unsigned haz,
                           input int unsigned delay_min, input int unsigned delay_max,
                           input int unsigned ids);
    ar_percent = ar;
    write_percent = (aw > w) ? aw : w;
    aw_percent = aw;
    w_percent = w;
    r_ready_percent = ready;
    b_ready_percent = ready;
    haz_ready_percent = haz;
    min_delay = delay_min;
    max_delay = delay_max;
    id_span = ids;
  endtask

  task automatic reset_cycle(input int unsigned low_cycles);
    @(negedge clk);
    rst_n = 0;
    top_host_open = 0;
    clear_model();
    repeat (low_cycles) @(negedge clk);
    rst_n = 1;
  endtask

  // Full-rate streams of hits, for the port throughput
  task automatic measure_throughput(input int unsigned ids, output real read_rate);
    int unsigned start_reads;
    longint start_cycle;
    set_shape(100, 0, 0, 100, 100, 1, 1, ids);
    hits_only  = 1;
    traffic_on = 1;
    repeat (200) @(negedge clk);
    start_reads = reads_done;
    start_cycle = cycles;
    repeat (2000) @(negedge clk);
    read_rate = real'(reads_done - start_reads) / real'(cycles - start_cycle);
    drain(20000);
    hits_only = 0;
  endtask

  // Close the port, as init does, while a write has only one half in. The
  // partner must still be taken and the host must go idle, with no new
  // request accepted.
  int unsigned half_closes;
  int unsigned half_close_aw_only;
  int unsigned half_close_w_only;

  task automatic close_with_half_write(input int unsigned aw, input int unsigned w);
    int unsigned waited = 0;
    int unsigned reads_before;
    set_shape(30, aw, w, 80, 80, 1, 30, 64);
    traffic_on = 1;
    while (!dut.wr.wr_host_partial && waited < 5000) begin
      @(negedge clk);
      waited++;
    end
    if (!dut.wr.wr_host_partial) begin
      fail("no write was half in before the port closed");
      return;
    end
    half_closes++;
    if (aw_only != 0) half_close_aw_only++;
    if (w_only != 0) half_close_w_only++;
    top_host_open = 0;
    traffic_on = 0;
    set_shape(30, 100, 100, 100, 100, 1, 30, 64);
    repeat (2) @(negedge clk);
    reads_before = reads_by_kind[KIND_LEGAL] + reads_by_kind[KIND_MALFORMED] +
        reads_by_kind[KIND_BEYOND];
    waited = 0;
    while (host_top_busy && waited < 20000) begin
      @(negedge clk);
      waited++;
    end
    if (host_top_busy) fail("host never went idle with the port closed and a write half in");
    if (aw_only != 0 || w_only != 0)
      fail($sformatf("%0d AW and %0d W still without their partner", aw_only, w_only));
    if (reads_by_kind[KIND_LEGAL] + reads_by_kind[KIND_MALFORMED] + reads_by_kind[KIND_BEYOND] !=
        reads_before)
      fail("AR accepted while the port was closed");
    top_host_open = 1;
    drain(20000);
  endtask

  real many_id_rate;
  real one_id_rate;
  real write_rate;

  int unsigned seed;

  initial begin
    seed = 32'h4057_0001;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    errors = 0;
    cycles = 0;
    serial_next = 0;
    traffic_on = 0;
    hits_only = 0;
    error_percent = 15;
    late_resolve_percent = 20;
    frames_before_resolve = 0;
    half_closes = 0;
    half_close_aw_only = 0;
    half_close_w_only = 0;
    set_shape(50, 50, 50, 70, 70, 1, 40, 16);
    rst_n = 0;
    top_host_open = 0;
    open_pages = 0;
    csr_host_open_pages = '0;
    clear_model();
    repeat (4) @(negedge clk);
    rst_n = 1;

    // Requests presented from the first cycle after reset wait for the port to
    // open, and before the first init they see no capacity
    traffic_on = 1;
    repeat (30) @(negedge clk);
    top_host_open = 1;
    run_phase(500);
    drain(20000);
    open_pages = OPEN_PAGES;
    csr_host_open_pages = capacity_t'(OPEN_PAGES);

    // Mixed traffic with backpressure everywhere
    run_phase(6000);

    // Few IDs, long completion delays: fill both tracker pools
    set_shape(90, 90, 90, 90, 90, 300, 2500, 4);
    run_phase(5000);
    set_shape(50, 50, 50, 60, 60, 1, 40, 16);
    run_phase(3000);

    // W ahead of AW: AW held back
    set_shape(40, 5, 90, 80, 80, 1, 30, 64);
    run_phase(3000);
    set_shape(40, 90, 10, 80, 80, 1, 30, 64);
    run_phase(3000);
    drain(60000);

    // Reset in mid-traffic, then the port opens again
    set_shape(70, 70, 70, 60, 60, 5, 200, 32);
    run_phase(3000);
    reset_cycle(3);
    traffic_on = 1;
    repeat (20) @(negedge clk);
    top_host_open = 1;
    run_phase(4000);
    drain(60000);

    // Resolutions long after the frames, as after map-cache misses
    late_resolve_percent = 80;
    set_shape(60, 40, 40, 80, 80, 1, 60, 8);
    run_phase(4000);
    drain(60000);
    late_resolve_percent = 20;

    // The port closes with a write half in, W first and then AW first
    for (int round = 0; round < 4; round++) begin
      close_with_half_write(5, 90);
      close_with_half_write(90, 10);
    end
    if (half_close_aw_only == 0 || half_close_w_only == 0)
      fail("the port never closed with an AW alone or a W alone");

    // Throughput of hit streams
    late_resolve_percent = 0;
    measure_throughput(1024, many_id_rate);
    measure_throughput(1, one_id_rate);
    begin
      int unsigned start_writes;
      longint start_cycle;
      set_shape(0, 100, 100, 100, 100, 1, 1, 1024);
      hits_only  = 1;
      traffic_on = 1;
      repeat (200) @(negedge clk);
      start_writes = writes_done;
      start_cycle  = cycles;
      repeat (2000) @(negedge clk);
      write_rate = real'(writes_done - start_writes) / real'(cycles - start_cycle);
      drain(20000);
      hits_only = 0;
    end

    $display("host: %0d reads (%0d legal, %0d malformed, %0d beyond capacity), %0d writes",
             reads_done, reads_by_kind[KIND_LEGAL], reads_by_kind[KIND_MALFORMED],
             reads_by_kind[KIND_BEYOND], writes_done);
    $display("host: writes by kind %0d legal, %0d malformed, %0d beyond; %0d with W before AW",
             writes_by_kind[KIND_LEGAL], writes_by_kind[KIND_MALFORMED],
             writes_by_kind[KIND_BEYOND], w_before_aw);
    $display(
        "host: most outstanding %0d reads (limit %0d), %0d writes (limit %0d), %0d cycles at the write limit",
        max_reads_outstanding, READ_LIMIT, max_writes_outstanding, WRITE_LIMIT, limit_waits);
    $display(
        "host: hit reads per cycle %.2f over 1024 IDs, %.2f on one ID; writes per cycle %.2f (target 1.00)",
        many_id_rate, one_id_rate, write_rate);
    $display("host: AR to hazard request at least %0d cycles, completion to R at least %0d cycles",
             min_request_latency, min_response_latency);
    $display(
        "host: %0d final frames before their resolution; port closed %0d times with a write half in (%0d with an AW alone, %0d with a W alone)",
        frames_before_resolve, half_closes, half_close_aw_only, half_close_w_only);
    if (frames_before_resolve == 0) fail("no final frame came before its resolution");
    if (max_reads_outstanding != READ_LIMIT || max_writes_outstanding != WRITE_LIMIT)
      fail("the tracker limits were not reached");
    if (errors == 0) begin
      $display("PASS: tb_host");
      $finish;
    end else begin
      $display("FAIL: tb_host, %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
