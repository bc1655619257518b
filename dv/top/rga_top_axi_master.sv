// AXI4 host-port master with random VALID and READY gaps and per-ID checks
module rga_top_axi_master
  import rga_pkg::*;
  import rga_top_tb_pkg::*;
#(
    parameter int unsigned ADDR_WIDTH = 24
) (
    input logic clk,
    input logic rst_n,

    output axi_id_t s_axi_awid,
    output logic [ADDR_WIDTH-1:0] s_axi_awaddr,
    output logic [7:0] s_axi_awlen,
    output logic [2:0] s_axi_awsize,
    output logic [1:0] s_axi_awburst,
    output logic s_axi_awlock,
    output logic [3:0] s_axi_awcache,
    output logic [2:0] s_axi_awprot,
    output logic [3:0] s_axi_awqos,
    output logic s_axi_awvalid,
    input logic s_axi_awready,

    output line_data_t s_axi_wdata,
    output line_mask_t s_axi_wstrb,
    output logic s_axi_wlast,
    output logic s_axi_wvalid,
    input logic s_axi_wready,

    input axi_id_t s_axi_bid,
    input logic [1:0] s_axi_bresp,
    input logic s_axi_bvalid,
    output logic s_axi_bready,

    output axi_id_t s_axi_arid,
    output logic [ADDR_WIDTH-1:0] s_axi_araddr,
    output logic [7:0] s_axi_arlen,
    output logic [2:0] s_axi_arsize,
    output logic [1:0] s_axi_arburst,
    output logic s_axi_arlock,
    output logic [3:0] s_axi_arcache,
    output logic [2:0] s_axi_arprot,
    output logic [3:0] s_axi_arqos,
    output logic s_axi_arvalid,
    input logic s_axi_arready,

    input axi_id_t s_axi_rid,
    input line_data_t s_axi_rdata,
    input logic [1:0] s_axi_rresp,
    input logic s_axi_rlast,
    input logic s_axi_rvalid,
    output logic s_axi_rready
);

  localparam int unsigned IDS = 1 << AXI_ID_WIDTH;

  rga_page_model model;

  // Backpressure knobs, in percent
  int unsigned ar_valid_percent = 100;
  int unsigned aw_valid_percent = 100;
  int unsigned w_valid_percent = 100;
  int unsigned r_ready_percent = 100;
  int unsigned b_ready_percent = 100;

  // Requests waiting for their handshakes, and outstanding ones per ID
  rga_axi_requests requests = new(ADDR_WIDTH);
  rga_read_txn read_fifo[IDS][$];
  rga_write_txn write_fifo[IDS][$];
  rga_write_txn w_beat_order[$];

  longint unsigned cycle = 0;
  int unsigned reads_outstanding = 0;
  int unsigned writes_outstanding = 0;
  int unsigned peak_reads_outstanding = 0;
  int unsigned peak_writes_outstanding = 0;
  longint unsigned reads_completed = 0;
  longint unsigned writes_completed = 0;
  longint unsigned w_before_aw = 0;
  int unsigned errors = 0;

  // Progress watchdog and age limit. While requests are open, one of them
  // must complete (R with RLAST, or B) at least every progress_cycles, and
  // no accepted request may stay open past age_cycles, which is checked
  // every AGE_SCAN_CYCLES. A test that holds a port on purpose for longer
  // raises them.
  longint unsigned progress_cycles = 50000;
  longint unsigned age_cycles = 100000;
  longint unsigned peak_age = 0;
  localparam int unsigned AGE_SCAN_CYCLES = 1024;
  localparam int unsigned REPORT_IDS = 32;
  longint unsigned last_completion_cycle = 0;
  longint unsigned last_handshake_cycle = 0;

  // Open requests per AXI ID, oldest first, for a hang report
  function automatic void report_open();
    int unsigned ids_shown;
    longint unsigned read_age;
    longint unsigned write_age;
    ids_shown = 0;
    $display("open: %0d reads and %0d writes pending at cycle %0d, last completion at %0d,",
             requests.reads_pending, requests.writes_pending, cycle, last_completion_cycle);
    $display("open: last handshake at %0d, %0d reads and %0d writes accepted and open",
             last_handshake_cycle, reads_outstanding, writes_outstanding);
    for (int i = 0; i < IDS; i++) begin
      if (read_fifo[i].size() == 0 && write_fifo[i].size() == 0) continue;
      ids_shown++;
      if (ids_shown > REPORT_IDS) continue;
      read_age  = (read_fifo[i].size() != 0) ? cycle - longint'(read_fifo[i][0].ar_cycle) : 0;
      write_age = (write_fifo[i].size() != 0) ? cycle - longint'(write_fifo[i][0].aw_cycle) : 0;
      $display("open: ID %0h: %0d reads, oldest %0d cycles (read %0d of %h)", i,
               read_fifo[i].size(), read_age,
               (read_fifo[i].size() != 0) ? read_fifo[i][0].serial : 0,
               (read_fifo[i].size() != 0) ? read_fifo[i][0].addr : 0);
      $display("open: ID %0h: %0d writes, oldest %0d cycles (write %0d to %h, W at %0d)", i,
               write_fifo[i].size(), write_age,
               (write_fifo[i].size() != 0) ? write_fifo[i][0].serial : 0,
               (write_fifo[i].size() != 0) ? write_fifo[i][0].addr : 0,
               (write_fifo[i].size() != 0) ? write_fifo[i][0].w_cycle : 0);
    end
    if (ids_shown > REPORT_IDS) $display("open: %0d more IDs", ids_shown - REPORT_IDS);
    $display("open: %0d reads, %0d writes and %0d W beats not yet accepted",
             requests.ar_queue.size(), requests.aw_queue.size(), requests.w_queue.size());
    if (requests.ar_queue.size() != 0) begin
      $display("open: next AR is read %0d of %h", requests.ar_queue[0].serial,
               requests.ar_queue[0].addr);
    end
    if (requests.aw_queue.size() != 0) begin
      $display("open: next AW is write %0d to %h", requests.aw_queue[0].serial,
               requests.aw_queue[0].addr);
    end
    $fflush();
  endfunction

  // Age of the oldest accepted request still open
  function automatic longint unsigned oldest_age();
    longint unsigned age;
    age = 0;
    for (int i = 0; i < IDS; i++) begin
      if (read_fifo[i].size() != 0 && cycle - longint'(read_fifo[i][0].ar_cycle) > age) begin
        age = cycle - longint'(read_fifo[i][0].ar_cycle);
      end
      if (write_fifo[i].size() != 0 && write_fifo[i][0].aw_cycle >= 0 &&
          cycle - longint'(write_fifo[i][0].aw_cycle) > age) begin
        age = cycle - longint'(write_fifo[i][0].aw_cycle);
      end
    end
    return age;
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom() % 100) < percent;
  endfunction

  function automatic void fail(string text);
    errors++;
    $display("FAIL: axi @%0d: %s", cycle, text);
    $fflush();
  endfunction

  // Request issue, non-blocking; the handle completes later
  function automatic rga_read_txn read(longint unsigned addr, axi_id_t id, logic [7:0] len = 8'd0,
                                       logic [2:0] size = 3'(AXI_SIZE_LINE),
                                       logic [1:0] burst = AXI_BURST_INCR, logic lock = 1'b0);
    return requests.read(addr, id, len, size, burst, lock);
  endfunction

  function automatic rga_write_txn write(longint unsigned addr, axi_id_t id, line_data_t data,
                                         line_mask_t strobe, logic [7:0] len = 8'd0,
                                         logic [2:0] size = 3'(AXI_SIZE_LINE),
                                         logic [1:0] burst = AXI_BURST_INCR, logic lock = 1'b0);
    return requests.write(addr, id, data, strobe, len, size, burst, lock);
  endfunction

  task automatic wait_read(rga_read_txn txn);
    while (!txn.done) @(posedge clk);
  endtask

  task automatic wait_write(rga_write_txn txn);
    while (!txn.done) @(posedge clk);
  endtask

  task automatic wait_all();
    while (requests.reads_pending != 0 || requests.writes_pending != 0) @(posedge clk);
  endtask

  // Reset: requests not yet answered are dropped, and none may answer later
  function automatic void drop_all();
    requests.drop_all();
    w_beat_order.delete();
    foreach (read_fifo[i]) read_fifo[i].delete();
    foreach (write_fifo[i]) write_fifo[i].delete();
    reads_outstanding  = 0;
    writes_outstanding = 0;
  endfunction

  function automatic void set_backpressure(int unsigned valid_percent, int unsigned ready_percent);
    ar_valid_percent = valid_percent;
    aw_valid_percent = valid_percent;
    w_valid_percent  = valid_percent;
    r_ready_percent  = ready_percent;
    b_ready_percent  = ready_percent;
  endfunction

  // Responses
  function automatic void take_b();
    rga_write_txn txn;
    if (write_fifo[s_axi_bid].size() == 0) begin
      fail($sformatf("B with ID %0h and no outstanding write", s_axi_bid));
      return;
    end
    txn = write_fifo[s_axi_bid].pop_front();
    if (txn.w_cycle < 0) fail($sformatf("B for write %0d before its W", txn.serial));
    txn.b_cycle = longint'(cycle);
    txn.resp = axi_resp_e'(s_axi_bresp);
    txn.done = 1'b1;
    if (txn.resp != txn.expected_resp) begin
      fail($sformatf(
           "write %0d to %h: BRESP %0d, expected %0d",
           txn.serial,
           txn.addr,
           txn.resp,
           txn.expected_resp
           ));
    end
    if (txn.expected_resp == RESP_OKAY) model.write_done(txn);
    writes_outstanding--;
    requests.writes_pending--;
    writes_completed++;
  endfunction

  function automatic void take_r();
    rga_read_txn txn;
    string problem;
    if (read_fifo[s_axi_rid].size() == 0) begin
      fail($sformatf("R with ID %0h and no outstanding read", s_axi_rid));
      return;
    end
    txn = read_fifo[s_axi_rid][0];
    txn.beats++;
    if (s_axi_rlast != (txn.beats == int'(txn.len) + 1)) begin
      fail($sformatf(
           "read %0d: RLAST %0b on beat %0d of %0d",
           txn.serial,
           s_axi_rlast,
           txn.beats,
           int'(txn.len) + 1
           ));
    end
    if (txn.beats == 1 || s_axi_rresp != RESP_OKAY) txn.resp = axi_resp_e'(s_axi_rresp);
    txn.data = s_axi_rdata;
    if (!s_axi_rlast) return;
    void'(read_fifo[s_axi_rid].pop_front());
    txn.r_cycle = longint'(cycle);
    txn.done = 1'b1;
    problem = model.check_read(txn);
    if (problem != "") begin
      fail($sformatf("read %0d of %h (ID %0h): %s", txn.serial, txn.addr, txn.id, problem));
    end
    if (txn.expected_resp == RESP_OKAY) model.read_done(txn);
    reads_outstanding--;
    requests.reads_pending--;
    reads_completed++;
  endfunction

  // Channel process. Responses are taken before requests, so a read accepted
  // in the cycle of a B is placed after that write, and a same-cycle AW/W is
  // placed after the read.
  always @(posedge clk or negedge rst_n) begin
    rga_read_txn read_txn;
    rga_write_txn write_txn;
    longint unsigned age;
    if (!rst_n) begin
      s_axi_arvalid <= 1'b0;
      s_axi_awvalid <= 1'b0;
      s_axi_wvalid  <= 1'b0;
      s_axi_rready  <= 1'b0;
      s_axi_bready  <= 1'b0;
    end else begin
      cycle++;
      if ((s_axi_arvalid && s_axi_arready) || (s_axi_awvalid && s_axi_awready) ||
          (s_axi_wvalid && s_axi_wready) || (s_axi_bvalid && s_axi_bready) ||
          (s_axi_rvalid && s_axi_rready)) begin
        last_handshake_cycle = cycle;
      end
      if ((s_axi_bvalid && s_axi_bready) || (s_axi_rvalid && s_axi_rready && s_axi_rlast) ||
          (requests.reads_pending == 0 && requests.writes_pending == 0)) begin
        last_completion_cycle = cycle;
      end else if (cycle - last_completion_cycle > progress_cycles) begin
        fail($sformatf(
             "watchdog: no request completed for %0d cycles with %0d reads and %0d writes pending",
             progress_cycles,
             requests.reads_pending,
             requests.writes_pending
             ));
        report_open();
        $fatal(1);
      end
      if (cycle % AGE_SCAN_CYCLES == 0) begin
        age = oldest_age();
        if (age > peak_age) peak_age = age;
        if (age > age_cycles) begin
          fail($sformatf("watchdog: a request has been open for more than %0d cycles", age_cycles));
          report_open();
          $fatal(1);
        end
      end

      if (s_axi_bvalid && s_axi_bready) take_b();
      if (s_axi_rvalid && s_axi_rready) take_r();

      // AR
      if (s_axi_arvalid && s_axi_arready) begin
        read_txn = requests.ar_queue.pop_front();
        read_txn.ar_cycle = longint'(cycle);
        read_fifo[read_txn.id].push_back(read_txn);
        model.read_accepted(read_txn);
        reads_outstanding++;
        if (reads_outstanding > peak_reads_outstanding) peak_reads_outstanding = reads_outstanding;
      end
      if (!s_axi_arvalid || s_axi_arready) begin
        if (requests.ar_queue.size() != 0 && chance(ar_valid_percent)) begin
          s_axi_arvalid <= 1'b1;
          s_axi_arid <= requests.ar_queue[0].id;
          s_axi_araddr <= ADDR_WIDTH'(requests.ar_queue[0].addr);
          s_axi_arlen <= requests.ar_queue[0].len;
          s_axi_arsize <= requests.ar_queue[0].size;
          s_axi_arburst <= requests.ar_queue[0].burst;
          s_axi_arlock <= requests.ar_queue[0].lock;
          s_axi_arcache <= 4'($urandom());
          s_axi_arprot <= 3'($urandom());
          s_axi_arqos <= 4'($urandom());
        end else begin
          s_axi_arvalid <= 1'b0;
        end
      end

      // AW, which may be held back until its W is in
      if (s_axi_awvalid && s_axi_awready) begin
        write_txn = requests.aw_queue.pop_front();
        write_txn.aw_cycle = longint'(cycle);
        write_fifo[write_txn.id].push_back(write_txn);
        if (write_txn.w_beats != 0) w_before_aw++;
        else writes_outstanding++;
        if (writes_outstanding > peak_writes_outstanding) begin
          peak_writes_outstanding = writes_outstanding;
        end
      end
      if (!s_axi_awvalid || s_axi_awready) begin
        if (requests.aw_queue.size() != 0 && chance(
                aw_valid_percent
            ) && !(requests.aw_queue[0].aw_after_w && requests.aw_queue[0].w_cycle < 0)) begin
          s_axi_awvalid <= 1'b1;
          s_axi_awid <= requests.aw_queue[0].id;
          s_axi_awaddr <= ADDR_WIDTH'(requests.aw_queue[0].addr);
          s_axi_awlen <= requests.aw_queue[0].len;
          s_axi_awsize <= requests.aw_queue[0].size;
          s_axi_awburst <= requests.aw_queue[0].burst;
          s_axi_awlock <= requests.aw_queue[0].lock;
          s_axi_awcache <= 4'($urandom());
          s_axi_awprot <= 3'($urandom());
          s_axi_awqos <= 4'($urandom());
        end else begin
          s_axi_awvalid <= 1'b0;
        end
      end

      // W beats go in AW order and do not wait for their AW
      if (s_axi_wvalid && s_axi_wready) begin
        write_txn = requests.w_queue[0];
        if (write_txn.w_beats == 0 && write_txn.aw_cycle < 0) writes_outstanding++;
        write_txn.w_beats++;
        if (s_axi_wlast) begin
          write_txn.w_cycle = longint'(cycle);
          void'(requests.w_queue.pop_front());
        end
      end
      if (!s_axi_wvalid || s_axi_wready) begin
        if (requests.w_queue.size() != 0 && chance(w_valid_percent)) begin
          s_axi_wvalid <= 1'b1;
          s_axi_wdata  <= requests.w_queue[0].data;
          s_axi_wstrb  <= requests.w_queue[0].strobe;
          s_axi_wlast  <= requests.w_queue[0].w_beats == int'(requests.w_queue[0].len);
        end else begin
          s_axi_wvalid <= 1'b0;
        end
      end

      s_axi_rready <= chance(r_ready_percent);
      s_axi_bready <= chance(b_ready_percent);
    end
  end

endmodule
