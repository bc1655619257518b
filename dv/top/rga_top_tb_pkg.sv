// Register map, transactions and page model of the top-level testbench
package rga_top_tb_pkg;
  import rga_pkg::*;

  // Register offsets
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_BUILD = 12'h004;
  localparam logic [11:0] REG_CAPACITY_PAGES = 12'h008;
  localparam logic [11:0] REG_FRAMES = 12'h00C;
  localparam logic [11:0] REG_MAP_ENTRIES = 12'h010;
  localparam logic [11:0] REG_MODE_CTRL = 12'h040;
  localparam logic [11:0] REG_MU_BLK = 12'h044;
  localparam logic [11:0] REG_MU_HUFF = 12'h048;
  localparam logic [11:0] REG_PHI = 12'h04C;
  localparam logic [11:0] REG_FREE_FRAME_LOW = 12'h050;
  localparam logic [11:0] REG_SCRUB_INTERVAL = 12'h054;
  localparam logic [11:0] REG_HOST_PAGES = 12'h058;
  localparam logic [11:0] REG_CAPACITY_LOW = 12'h05C;
  localparam logic [11:0] REG_DRAM_LATENCY = 12'h064;
  localparam logic [11:0] REG_SLAB_LIMIT = 12'h080;
  localparam logic [11:0] REG_ERASED_DEVICE = 12'h0A0;
  localparam logic [11:0] REG_CMD = 12'h100;
  localparam logic [11:0] REG_CMD_STATUS = 12'h104;
  localparam logic [11:0] REG_ZERO_START = 12'h108;
  localparam logic [11:0] REG_ZERO_COUNT = 12'h10C;
  localparam logic [11:0] REG_STATUS = 12'h200;
  localparam logic [11:0] REG_INT_STATUS = 12'h204;
  localparam logic [11:0] REG_INT_ENABLE = 12'h208;
  localparam logic [11:0] REG_INT_RAW = 12'h20C;
  localparam logic [11:0] REG_STAT_BASE = 12'h300;
  localparam logic [11:0] STAT_STRIDE = 12'h020;
  localparam logic [11:0] STAT_READS_LO = 12'h00C;
  localparam logic [11:0] REG_ERR_CRC = 12'h400;
  localparam logic [11:0] REG_ERR_CORRECTED = 12'h404;
  localparam logic [11:0] REG_ERR_UNCORRECTABLE = 12'h408;
  localparam logic [11:0] REG_ERR_ECC_FETCH = 12'h410;
  localparam logic [11:0] REG_ERR_INLINE_CORRECTED = 12'h418;
  localparam logic [11:0] REG_FREE_STRIPES = 12'h500;
  localparam logic [11:0] REG_FREE_FRAMES = 12'h520;
  localparam logic [11:0] REG_SLAB_BASE = 12'h524;

  localparam logic [31:0] ID_VALUE = 32'h5247_0100;

  // Register fields
  localparam int unsigned CMD_INIT = 0;
  localparam int unsigned CMD_FLUSH = 1;
  localparam int unsigned CMD_INVALIDATE = 2;
  localparam int unsigned CMD_ZERO_RANGE = 3;
  localparam int unsigned STATUS_READY = 0;
  localparam int unsigned STATUS_INIT_DONE = 1;
  localparam int unsigned STATUS_CMD_BUSY = 2;
  localparam int unsigned STATUS_CAPACITY_LOW = 3;
  localparam int unsigned STATUS_IDLE = 4;
  localparam int unsigned INT_INIT_DONE = 0;
  localparam int unsigned INT_CMD_DONE = 1;
  localparam int unsigned INT_CAPACITY_LOW = 2;
  localparam int unsigned INT_UNCORRECTABLE = 3;
  localparam int unsigned READY_CYCLES = 8192;

  localparam int unsigned AXI_SIZE_LINE = 6;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;

  // Requests, as the bus-functional model tracks them
  class rga_read_txn;
    longint unsigned serial;
    axi_id_t id;
    longint unsigned addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic lock;
    axi_resp_e expected_resp;
    bit may_poison;
    line_data_t candidates[$];
    longint ar_cycle = -1;
    longint r_cycle = -1;
    int unsigned beats;
    axi_resp_e resp;
    line_data_t data;
    bit done;
  endclass

  class rga_write_txn;
    longint unsigned serial;
    axi_id_t id;
    longint unsigned addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic lock;
    line_data_t data;
    line_mask_t strobe;
    bit aw_after_w;
    int unsigned w_beats;
    axi_resp_e expected_resp;
    longint aw_cycle = -1;
    longint w_cycle = -1;
    longint b_cycle = -1;
    axi_resp_e resp;
    bit done;
  endclass

  class rga_page_log;
    rga_write_txn writes[$];
    int unsigned reads_outstanding;
  endclass

  function automatic line_data_t merge_line(line_data_t old_data, line_data_t new_data,
                                            line_mask_t strobe);
    line_data_t result;
    result = old_data;
    for (int b = 0; b < LINE_BYTES; b++) begin
      if (strobe[b]) result[8*b+:8] = new_data[8*b+:8];
    end
    return result;
  endfunction

  // Transaction-level page model. A read is placed at its AR handshake and a
  // write somewhere between its last AW/W handshake and its B, so a read may
  // return any value from the prefixes of the page's writes in that window.
  class rga_page_model;
    line_data_t base[longint unsigned];
    rga_page_log logs[longint unsigned];
    bit poison_allowed[longint unsigned];
    // Lines a test has seen poisoned, which the dump expects poisoned
    bit line_poisoned[longint unsigned];
    longint line_rewritten[longint unsigned];
    bit touched[longint unsigned];
    longint unsigned host_pages;
    bit init_done;

    function new(longint unsigned pages);
      host_pages = pages;
      init_done  = 1'b0;
    endfunction

    function axi_resp_e expected_resp(longint unsigned addr, logic [7:0] len, logic [2:0] size,
                                      logic [1:0] burst);
      if (len != 0 || size != AXI_SIZE_LINE || burst == 2'b11 || addr[5:0] != 0) return RESP_SLVERR;
      if (!init_done || (addr >> 12) >= host_pages) return RESP_DECERR;
      return RESP_OKAY;
    endfunction

    function rga_page_log log_of(longint unsigned page);
      if (!logs.exists(page)) logs[page] = new();
      return logs[page];
    endfunction

    function line_data_t line_value(longint unsigned line_addr);
      return base.exists(line_addr) ? base[line_addr] : '0;
    endfunction

    // Writes enter the page log in AW issue order
    function void write_issued(rga_write_txn txn);
      rga_page_log log;
      if (txn.expected_resp != RESP_OKAY) return;
      log = log_of(txn.addr >> 12);
      log.writes.push_back(txn);
      touched[txn.addr>>12] = 1'b1;
    endfunction

    function void read_accepted(rga_read_txn txn);
      rga_page_log log;
      longint unsigned line_addr;
      int lowest;
      int highest;
      line_data_t value;
      txn.candidates.delete();
      if (txn.expected_resp != RESP_OKAY) return;
      line_addr = txn.addr >> 6;
      log = log_of(txn.addr >> 12);
      log.reads_outstanding++;
      txn.may_poison = line_poisoned.exists(line_addr) ||
          (poison_allowed.exists(txn.addr >> 12) &&
           !(line_rewritten.exists(line_addr) && line_rewritten[line_addr] <= txn.ar_cycle));

      // Writes surely before the read, and writes that may be
      lowest = 0;
      highest = 0;
      foreach (log.writes[i]) begin
        if (log.writes[i].b_cycle >= 0 && log.writes[i].b_cycle <= txn.ar_cycle) lowest = i + 1;
      end
      foreach (log.writes[i]) begin
        if (log.writes[i].aw_cycle < 0 || log.writes[i].w_cycle < 0 ||
            log.writes[i].aw_cycle >= txn.ar_cycle || log.writes[i].w_cycle >= txn.ar_cycle) begin
          break;
        end
        highest = i + 1;
      end
      if (highest < lowest) highest = lowest;

      value = line_value(line_addr);
      for (int i = 0; i < highest; i++) begin
        if (i >= lowest) txn.candidates.push_back(value);
        if ((log.writes[i].addr >> 6) == line_addr) begin
          value = merge_line(value, log.writes[i].data, log.writes[i].strobe);
        end
      end
      txn.candidates.push_back(value);
    endfunction

    // Writes leave the log once B is in and no read of the page is open
    function void fold(longint unsigned page);
      rga_page_log  log;
      rga_write_txn txn;
      if (!logs.exists(page)) return;
      log = logs[page];
      if (log.reads_outstanding != 0) return;
      while (log.writes.size() != 0 && log.writes[0].b_cycle >= 0) begin
        txn = log.writes.pop_front();
        base[txn.addr>>6] = merge_line(line_value(txn.addr >> 6), txn.data, txn.strobe);
      end
    endfunction

    // A whole-line write clears that line's poison once its B is in
    function void write_done(rga_write_txn txn);
      if (txn.strobe == '1) line_poisoned.delete(txn.addr >> 6);
      if (txn.strobe == '1 && poison_allowed.exists(
              txn.addr >> 12
          ) && !line_rewritten.exists(
              txn.addr >> 6
          )) begin
        line_rewritten[txn.addr>>6] = txn.b_cycle;
      end
      fold(txn.addr >> 12);
    endfunction

    // Returns an empty string when the read's response is allowed
    function string check_read(rga_read_txn txn);
      rga_page_log log;
      if (txn.expected_resp != RESP_OKAY) begin
        if (txn.resp != txn.expected_resp) begin
          return $sformatf("RESP %0d, expected %0d", txn.resp, txn.expected_resp);
        end
        if (txn.data != '0) return "error response with nonzero data";
        return "";
      end
      log = log_of(txn.addr >> 12);
      log.reads_outstanding--;
      if (txn.resp == RESP_SLVERR && txn.may_poison) begin
        return (txn.data == '0) ? "" : "SLVERR with nonzero data";
      end
      if (txn.resp != RESP_OKAY) return $sformatf("RESP %0d, expected OKAY", txn.resp);
      foreach (txn.candidates[i]) if (txn.data == txn.candidates[i]) return "";
      return $sformatf(
          "data differs from all %0d allowed values (AR at %0d)\n%s",
          txn.candidates.size(),
          txn.ar_cycle,
          explain(
              txn, log
          )
      );
    endfunction

    // Where a read's data differs from each allowed value, and the writes
    // to its line still in the page log
    function string explain(rga_read_txn txn, rga_page_log log);
      string text;
      int differing;
      int first;
      text = "";
      foreach (txn.candidates[i]) begin
        differing = 0;
        first = -1;
        for (int b = 0; b < LINE_BYTES; b++) begin
          if (txn.data[8*b+:8] != txn.candidates[i][8*b+:8]) begin
            differing++;
            if (first < 0) first = b;
          end
        end
        text = {
          text,
          $sformatf(
              "  value %0d: %0d bytes differ, first byte %0d is %h, allowed %h\n",
              i,
              differing,
              first,
              txn.data[8*first+:8],
              txn.candidates[i][8*first+:8]
          )
        };
      end
      foreach (log.writes[i]) begin
        if ((log.writes[i].addr >> 6) != (txn.addr >> 6)) continue;
        text = {
          text,
          $sformatf(
              "  write %0d: AW %0d, W %0d, B %0d, strobe %h, byte %0d %h\n",
              log.writes[i].serial,
              log.writes[i].aw_cycle,
              log.writes[i].w_cycle,
              log.writes[i].b_cycle,
              log.writes[i].strobe,
              first,
              log.writes[i].data[8*first+:8]
          )
        };
      end
      return text;
    endfunction

    function void read_done(rga_read_txn txn);
      fold(txn.addr >> 12);
    endfunction

    // Whole-block events, applied while no request is in flight
    function void clear_all();
      base.delete();
      logs.delete();
      poison_allowed.delete();
      line_poisoned.delete();
      line_rewritten.delete();
      touched.delete();
    endfunction

    function void zero_pages(longint unsigned first, longint unsigned count);
      for (longint unsigned page = first; page < first + count; page++) begin
        for (int line = 0; line < LINES_PER_PAGE; line++) begin
          base.delete(page * LINES_PER_PAGE + line);
          line_poisoned.delete(page * LINES_PER_PAGE + line);
        end
        logs.delete(page);
        poison_allowed.delete(page);
      end
    endfunction

    function void drop_outstanding();
      foreach (logs[page]) begin
        logs[page].reads_outstanding = 0;
        logs[page].writes.delete();
      end
    endfunction

    // Expected image of every touched page, in the reference checker's format
    function void dump_expected(integer fd);
      foreach (touched[page]) begin
        fold(page);
        for (int line = 0; line < LINES_PER_PAGE; line++) begin
          if (poison_allowed.exists(page)) continue;
          if (line_poisoned.exists(page * LINES_PER_PAGE + line)) begin
            $fwrite(fd, "L %0h %0d POISON %0128h\n", page, line, 0);
            continue;
          end
          $fwrite(fd, "L %0h %0d OK %0128h\n", page, line, line_value(page * LINES_PER_PAGE + line
                  ));
        end
        if (poison_allowed.exists(page)) $fwrite(fd, "X %0h\n", page);
      end
    endfunction
  endclass

  // Host requests waiting for their AR, AW and W handshakes. Tests issue
  // them through this class, whose methods the testbench compiles once,
  // where a module function would be inlined at every call.
  class rga_axi_requests;
    rga_page_model model;
    longint unsigned address_mask;
    longint unsigned serial;
    int unsigned w_first_percent;
    int unsigned reads_pending;
    int unsigned writes_pending;
    rga_read_txn ar_queue[$];
    rga_write_txn aw_queue[$];
    rga_write_txn w_queue[$];

    function new(int unsigned address_width);
      address_mask = (64'd1 << address_width) - 1;
      serial = 0;
      w_first_percent = 0;
      reads_pending = 0;
      writes_pending = 0;
    endfunction

    function rga_read_txn read(longint unsigned addr, axi_id_t id, logic [7:0] len,
                               logic [2:0] size, logic [1:0] burst, logic lock);
      rga_read_txn txn;
      txn = new();
      txn.serial = serial++;
      txn.id = id;
      txn.addr = addr & address_mask;
      txn.len = len;
      txn.size = size;
      txn.burst = burst;
      txn.lock = lock;
      txn.expected_resp = model.expected_resp(txn.addr, len, size, burst);
      ar_queue.push_back(txn);
      reads_pending++;
      return txn;
    endfunction

    function rga_write_txn write(longint unsigned addr, axi_id_t id, line_data_t data,
                                 line_mask_t strobe, logic [7:0] len, logic [2:0] size,
                                 logic [1:0] burst, logic lock);
      rga_write_txn txn;
      txn = new();
      txn.serial = serial++;
      txn.id = id;
      txn.addr = addr & address_mask;
      txn.len = len;
      txn.size = size;
      txn.burst = burst;
      txn.lock = lock;
      txn.data = data;
      txn.strobe = strobe;
      txn.aw_after_w = ($urandom() % 100) < w_first_percent;
      txn.expected_resp = model.expected_resp(txn.addr, len, size, burst);
      model.write_issued(txn);
      aw_queue.push_back(txn);
      w_queue.push_back(txn);
      writes_pending++;
      return txn;
    endfunction

    // Reset: requests not yet presented are dropped
    function void drop_all();
      ar_queue.delete();
      aw_queue.delete();
      w_queue.delete();
      reads_pending  = 0;
      writes_pending = 0;
    endfunction
  endclass

endpackage
