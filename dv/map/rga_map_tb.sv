// Map cache unit test against a page-entry model and a DRAM map-table model
module rga_map_tb;
  import rga_pkg::*;
  import rga_chan_pkg::*;
  import rga_map_pkg::*;

  localparam rga_cfg_t CFG = CFG_REDUCED;
  localparam int unsigned SUBS = CFG.subchannels;
  localparam int unsigned PAGES = 1 << CFG.page_width;
  localparam int unsigned LINES = PAGES / MAP_ENTRIES_PER_STRIPE;
  localparam int unsigned SETS = CFG.map_entries / (MAP_ENTRIES_PER_STRIPE * MAP_WAYS);
  localparam int unsigned IDS = 1 << MAP_ID_WIDTH;
  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned PENDING_LIMIT = 5000;

  logic clk;
  logic rst_n;

  logic haz_map_req_valid;
  logic map_haz_req_ready;
  map_req_t haz_map_req;
  logic map_haz_result_valid;
  map_result_t map_haz_result;
  logic map_top_ready;

  logic map_chan_read_valid[SUBS];
  logic map_chan_read_ready[SUBS];
  chan_meta_read_t map_chan_read[SUBS];
  logic chan_map_rsp_valid[SUBS];
  logic chan_map_rsp_ready[SUBS];
  chan_meta_rsp_t chan_map_rsp[SUBS];
  logic map_chan_write_valid[SUBS];
  logic map_chan_write_ready[SUBS];
  stripe_write_t map_chan_write[SUBS];
  logic chan_write_done_valid[SUBS];
  chan_write_done_t chan_write_done[SUBS];
  logic map_csr_corrected;
  logic map_csr_error_valid;
  map_error_t map_csr_error;

  // Shared RS decoder with a rival requester beside the walker
  localparam int unsigned RS_USERS = 2;
  localparam int unsigned RS_MAP = 0;
  localparam int unsigned RS_RIVAL = 1;

  logic [RS_USERS-1:0] user_rsdec_valid;
  logic [RS_USERS-1:0] rsdec_user_ready;
  rga_integ_pkg::rs_request_t [RS_USERS-1:0] user_rsdec_request;
  logic [RS_USERS-1:0] rsdec_user_valid;
  rga_integ_pkg::rs_result_t rsdec_user_result;
  int unsigned rival_sent;
  int unsigned rival_received;
  int unsigned map_wait;
  int unsigned map_wait_max;

  rga_integ_rsdec_share #(
      .REQUESTERS(RS_USERS)
  ) rsdec (
      .clk(clk),
      .rst_n(rst_n),
      .user_rsdec_valid(user_rsdec_valid),
      .rsdec_user_ready(rsdec_user_ready),
      .user_rsdec_request(user_rsdec_request),
      .rsdec_user_valid(rsdec_user_valid),
      .rsdec_user_result(rsdec_user_result)
  );

  tb_rsdec_rival rival (
      .clk(clk),
      .rst_n(rst_n),
      .enable(1'b1),
      .rival_rsdec_valid(user_rsdec_valid[RS_RIVAL]),
      .rsdec_rival_ready(rsdec_user_ready[RS_RIVAL]),
      .rival_rsdec_request(user_rsdec_request[RS_RIVAL]),
      .rsdec_rival_valid(rsdec_user_valid[RS_RIVAL]),
      .rsdec_rival_result(rsdec_user_result),
      .rival_sent(rival_sent),
      .rival_received(rival_received)
  );

  // Longest wait of the walker's codeword for the decoder
  always @(posedge clk) begin
    if (!rst_n || !rsdec.slot_valid_q[RS_MAP] || rsdec.slot_grant[RS_MAP]) begin
      map_wait = 0;
    end else begin
      map_wait++;
      if (map_wait > map_wait_max) map_wait_max = map_wait;
    end
  end

  rga_map #(
      .CFG(CFG)
  ) dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .haz_map_req_valid    (haz_map_req_valid),
      .map_haz_req_ready    (map_haz_req_ready),
      .haz_map_req          (haz_map_req),
      .map_haz_result_valid (map_haz_result_valid),
      .map_haz_result       (map_haz_result),
      .map_top_ready        (map_top_ready),
      .top_map_clear        (1'b0),
      .map_top_idle         (),
      .top_map_scan_start   (scan_start),
      .top_map_scan_mode    (scan_mode),
      .map_top_scan_busy    (scan_busy),
      .map_chan_read_valid  (map_chan_read_valid),
      .map_chan_read_ready  (map_chan_read_ready),
      .map_chan_read        (map_chan_read),
      .chan_map_rsp_valid   (chan_map_rsp_valid),
      .chan_map_rsp_ready   (chan_map_rsp_ready),
      .chan_map_rsp         (chan_map_rsp),
      .map_chan_write_valid (map_chan_write_valid),
      .map_chan_write_ready (map_chan_write_ready),
      .map_chan_write       (map_chan_write),
      .chan_write_done_valid(chan_write_done_valid),
      .chan_write_done      (chan_write_done),
      .map_rsdec_valid      (user_rsdec_valid[RS_MAP]),
      .rsdec_map_ready      (rsdec_user_ready[RS_MAP]),
      .map_rsdec_request    (user_rsdec_request[RS_MAP]),
      .rsdec_map_valid      (rsdec_user_valid[RS_MAP]),
      .rsdec_map_result     (rsdec_user_result),
      .map_csr_corrected    (map_csr_corrected),
      .map_csr_error_valid  (map_csr_error_valid),
      .map_csr_error        (map_csr_error)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Scoreboard state
  int unsigned errors;
  longint unsigned cycle;
  stripe_data_t dram[LINES];
  map_entry_t model[PAGES];

  // Flush and invalidate scans
  logic scan_start;
  map_scan_mode_e scan_mode;
  logic scan_busy;
  int unsigned scan_cycles[2];

  task automatic run_scan(input map_scan_mode_e mode);
    int unsigned waited;
    @(negedge clk);
    scan_start = 1'b1;
    scan_mode  = mode;
    @(negedge clk);
    scan_start = 1'b0;
    waited = 1;
    while (scan_busy && (waited < 200000)) begin
      @(negedge clk);
      waited++;
    end
    if (scan_busy) fail("scan did not finish");
    scan_cycles[int'(mode)] = waited;
  endtask

  // After a flush every entry in DRAM matches the model
  task automatic check_flushed();
    int unsigned mismatches;
    mismatches = 0;
    for (int unsigned page = 0; page < PAGES; page++) begin
      if (line_entry(dram[page/4], page % 4) != model[page]) begin
        mismatches++;
      end
    end
    if (mismatches != 0) fail($sformatf("%0d entries not written back by the flush", mismatches));
  endtask
  string write_log_path;
  int write_log;

  logic exp_valid[IDS];
  logic exp_pending[IDS];
  map_op_e exp_op[IDS];
  page_t exp_page[IDS];
  map_entry_t exp_entry[IDS];
  logic exp_applied[IDS];
  longint unsigned exp_time[IDS];

  int unsigned requests_accepted;
  int unsigned finals_seen;
  int unsigned pendings_seen;
  int unsigned stripe_reads;
  int unsigned stripe_writes;
  int unsigned error_events;
  int unsigned max_mshrs;
  int unsigned mshr_full_cycles;
  int unsigned wb_hits;
  int unsigned wb_cancels;
  int unsigned wb_held_cycles;
  int unsigned replays;
  int unsigned max_waiters;
  int unsigned max_wb;
  int unsigned hit_latency_max;
  longint unsigned pending_latency_max;

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) begin
      $display("map: ERROR at cycle %0d: %s", cycle, message);
    end
  endtask

  function automatic map_entry_t line_entry(input stripe_data_t stripe, input int unsigned index);
    return map_entry_t'(stripe[128*index+:128]);
  endfunction

  task automatic model_from_dram();
    for (int unsigned page = 0; page < PAGES; page++) begin
      model[page] = line_entry(dram[page/4], page % 4);
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("map: FAIL watchdog expired at cycle %0d", cycle);
      $finish;
    end
  end

  // Subchannel model: reads return the table as it was at acceptance, in
  // order per subchannel, and writes reach the table at their done pulse
  typedef struct {
    longint unsigned due;
    meta_id_t id;
    stripe_data_t data;
  } read_item_t;

  typedef struct {
    longint unsigned due;
    int unsigned line;
    stripe_data_t data;
  } write_item_t;

  read_item_t read_queue[SUBS][$];
  write_item_t write_queue[SUBS][$];
  int unsigned read_ready_percent;
  int unsigned write_ready_percent;
  int unsigned latency_min;
  int unsigned latency_span;
  int unsigned write_delay_min;
  int unsigned corrupt_line;
  logic corrupt_armed;
  stripe_data_t corrupt_mask;
  int unsigned corrupt_reads;
  int unsigned corrected_events;

  // Every byte of the listed x4 devices flipped, as a failed device does
  function automatic stripe_data_t device_mask(input logic [9:0] devices);
    stripe_data_t mask;
    mask = '0;
    for (int device = 0; device < 10; device++) begin
      if (devices[device]) begin
        for (int b = 0; b < 8; b++) mask[8*(8*device+b)+:8] = 8'($urandom_range(255, 1));
      end
    end
    return mask;
  endfunction

  function automatic int unsigned stripe_line(input int unsigned sub, input stripe_addr_t addr);
    return int'(addr) * SUBS + sub;
  endfunction

  function automatic logic write_pending(input int unsigned line);
    for (int sub = 0; sub < SUBS; sub++) begin
      foreach (write_queue[sub][index]) begin
        if (write_queue[sub][index].line == line) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int sub = 0; sub < SUBS; sub++) begin
        read_queue[sub].delete();
        write_queue[sub].delete();
        map_chan_read_ready[sub] <= 1'b0;
        map_chan_write_ready[sub] <= 1'b0;
        chan_map_rsp_valid[sub] <= 1'b0;
        chan_write_done_valid[sub] <= 1'b0;
      end
    end else begin
      for (int sub = 0; sub < SUBS; sub++) begin
        // Read acceptance
        if (map_chan_read_valid[sub] && map_chan_read_ready[sub]) begin
          read_item_t  item;
          int unsigned line;
          line = stripe_line(sub, map_chan_read[sub].addr);
          if (line >= LINES) begin
            fail($sformatf("read of stripe %0d beyond the table", line));
            line = 0;
          end
          if (write_pending(line)) begin
            fail($sformatf("read of line %0d while its write-back is queued", line));
          end
          item.due = cycle + latency_min + $urandom_range(latency_span);
          if (read_queue[sub].size() != 0 && read_queue[sub][$].due > item.due) begin
            item.due = read_queue[sub][$].due;
          end
          item.id   = map_chan_read[sub].id;
          item.data = dram[line];
          if (corrupt_armed && line == corrupt_line) begin
            item.data ^= corrupt_mask;
            corrupt_reads++;
          end
          read_queue[sub].push_back(item);
          stripe_reads++;
        end

        // Response channel
        if (chan_map_rsp_valid[sub] && chan_map_rsp_ready[sub]) begin
          void'(read_queue[sub].pop_front());
        end
        if (read_queue[sub].size() != 0 && read_queue[sub][0].due <= cycle) begin
          chan_map_rsp_valid[sub] <= 1'b1;
          chan_map_rsp[sub].id <= read_queue[sub][0].id;
          chan_map_rsp[sub].data <= read_queue[sub][0].data;
        end else begin
          chan_map_rsp_valid[sub] <= 1'b0;
        end

        // Write acceptance
        if (map_chan_write_valid[sub] && map_chan_write_ready[sub]) begin
          write_item_t item;
          item.line = stripe_line(sub, map_chan_write[sub].addr);
          item.data = map_chan_write[sub].data;
          item.due  = cycle + write_delay_min + $urandom_range(30);
          if (map_chan_write[sub].kind != JOB_MAP_WRITE || !map_chan_write[sub].last) begin
            fail("map write with the wrong kind or last flag");
          end
          write_queue[sub].push_back(item);
          $fdisplay(write_log, "%0d %0160x", item.line, item.data);
          stripe_writes++;
        end

        // Write reaches the port
        chan_write_done_valid[sub] <= 1'b0;
        if (write_queue[sub].size() != 0 && write_queue[sub][0].due <= cycle) begin
          write_item_t item;
          item = write_queue[sub].pop_front();
          dram[item.line] = item.data;
          chan_write_done_valid[sub] <= 1'b1;
          chan_write_done[sub].kind  <= JOB_MAP_WRITE;
          chan_write_done[sub].addr  <= stripe_addr_t'(item.line / SUBS);
          chan_write_done[sub].last  <= 1'b1;
        end

        map_chan_read_ready[sub]  <= ($urandom_range(99) < read_ready_percent);
        map_chan_write_ready[sub] <= ($urandom_range(99) < write_ready_percent);
      end
    end
  end

  // Results against the model
  always @(posedge clk) begin
    if (rst_n && map_haz_result_valid) begin
      map_result_t result;
      result = map_haz_result;
      if (result.page / 4 == trace_line || result.id == trace_id) begin
        $display("trace %0d: result id %0d status %0d entry %032x", cycle, result.id,
                 result.status, result.entry);
      end
      if (!exp_valid[result.id]) begin
        fail($sformatf("result for id %0d with no request outstanding", result.id));
      end else if (result.op != exp_op[result.id] || result.page != exp_page[result.id]) begin
        fail($sformatf("result for id %0d names the wrong op or page", result.id));
      end else if (result.status == MAP_RESULT_PENDING) begin
        if (exp_pending[result.id]) begin
          fail($sformatf("second pending result for id %0d", result.id));
        end
        exp_pending[result.id] = 1'b1;
        pendings_seen++;
      end else begin
        if (result.entry != exp_entry[result.id]) begin
          fail($sformatf(
               "page %0d op %0d: entry %032x, model %032x",
               result.page,
               result.op,
               result.entry,
               exp_entry[result.id]
               ));
        end
        if (result.applied != exp_applied[result.id]) begin
          fail($sformatf(
               "page %0d op %0d: applied %0d, model %0d",
               result.page,
               result.op,
               result.applied,
               exp_applied[result.id]
               ));
        end
        if (!exp_pending[result.id] && cycle - exp_time[result.id] > hit_latency_max) begin
          hit_latency_max = int'(cycle - exp_time[result.id]);
        end
        if (exp_pending[result.id] && cycle - exp_time[result.id] > pending_latency_max) begin
          pending_latency_max = cycle - exp_time[result.id];
        end
        exp_valid[result.id] = 1'b0;
        finals_seen++;
      end
    end
  end

  // Figures from inside the cache
  always @(posedge clk) begin
    if (rst_n) begin
      int unsigned mshrs;
      int unsigned wb_entries;
      mshrs = $countones(dut.mshr_valid_q);
      wb_entries = $countones(dut.wb_map_valid);
      if (mshrs > max_mshrs) max_mshrs = mshrs;
      if (wb_entries > max_wb) max_wb = wb_entries;
      if (mshrs == MAP_MSHRS && haz_map_req_valid && !map_haz_req_ready) mshr_full_cycles++;
      if (dut.valid_b && dut.alloc_wb_b) wb_hits++;
      if (dut.write_back.send_cancel) wb_cancels++;
      if (dut.write_back.send_valid && !dut.write_back.send_cancel && dut.write_back.send_blocked)
        wb_held_cycles++;
      if (dut.replay_go) replays++;
      if (dut.write_back.send_go && dut.wb_map_line[dut.write_back.send_index] == trace_line) begin
        $display("trace %0d: write-back of line %0d sent from entry %0d", cycle, trace_line,
                 dut.write_back.send_index);
      end
      if (dut.valid_b && dut.alloc_wb_b && dut.line_b == trace_line) begin
        $display("trace %0d: line %0d taken back from the write-back buffer", cycle, trace_line);
      end
      if ($countones(dut.waiter_valid_q) > max_waiters)
        max_waiters = $countones(dut.waiter_valid_q);
      if (map_csr_corrected) begin
        corrected_events++;
      end
      if (map_csr_error_valid) begin
        error_events++;
        if (32'(map_csr_error.addr) * SUBS + 32'(map_csr_error.sub) != corrupt_line) begin
          fail("error event names the wrong stripe");
        end
      end
    end
  end

  // Outputs stay quiet in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      if (map_haz_req_ready || map_haz_result_valid || map_csr_error_valid) begin
        fail("request ready or result valid in reset");
      end
      for (int sub = 0; sub < SUBS; sub++) begin
        if (map_chan_read_valid[sub] || map_chan_write_valid[sub]) begin
          fail("stripe request valid in reset");
        end
      end
    end
  end

  // Request driver
  int unsigned next_id;
  int unsigned dropped_at_reset;

  function automatic int unsigned count_outstanding();
    int unsigned count;
    count = 0;
    for (int id = 0; id < IDS; id++) begin
      if (exp_valid[id]) count++;
    end
    return count;
  endfunction

  task automatic check_stuck();
    for (int id = 0; id < IDS; id++) begin
      if (exp_valid[id] && cycle - exp_time[id] > PENDING_LIMIT) begin
        fail($sformatf(
             "id %0d (page %0d) has no final result after %0d cycles",
             id,
             exp_page[id],
             PENDING_LIMIT
             ));
        exp_valid[id] = 1'b0;
      end
    end
  endtask

  function automatic map_entry_t random_entry();
    map_entry_t entry;
    entry = '0;
    entry.mode = rga_mode_e'($urandom_range(5));
    if (entry.mode != MODE_ZERO) begin
      entry.seg_log2 = 2'($urandom_range(2));
      entry.sub = 3'($urandom_range(SUBS - 1));
      entry.start_stripe = $urandom();
      entry.slab_class = 7'($urandom_range(65, 1));
      for (int chunk = 0; chunk < CHUNKS_PER_PAGE; chunk++) begin
        entry.chunk_len[chunk] = 13'($urandom_range(4096, 1));
      end
    end
    return entry;
  endfunction

  // Pages drawn by the current phase
  typedef enum int {
    PICK_ANY,
    PICK_THRASH,
    PICK_TIGHT,
    PICK_HOT
  } pick_e;

  pick_e pick;

  function automatic page_t pick_page();
    int unsigned line;
    case (pick)
      PICK_THRASH: begin
        // 48 lines over two sets, three times the ways
        line = ($urandom_range(1) * 5) % SETS + SETS * $urandom_range(23);
        return page_t'(line * 4 + $urandom_range(3));
      end
      PICK_TIGHT: begin
        // 20 lines of set 3, a few more than the ways
        line = 3 + SETS * $urandom_range(19);
        return page_t'(line * 4 + $urandom_range(3));
      end
      PICK_HOT: begin
        return page_t'($urandom_range(47));
      end
      default: begin
        return page_t'($urandom_range(PAGES - 1));
      end
    endcase
  endfunction

  task automatic drive(input int unsigned count, input int unsigned gap_percent,
                       input int unsigned lookup_percent);
    @(negedge clk);
    for (int unsigned index = 0; index < count; index++) begin
      map_req_t req;
      int unsigned roll;
      while (($urandom_range(
          99
      ) < gap_percent) || exp_valid[next_id]) begin
        haz_map_req_valid = 1'b0;
        @(negedge clk);
      end
      req.id = map_id_t'(next_id);
      req.page = pick_page();
      roll = $urandom_range(99);
      if (roll < lookup_percent) begin
        req.op = MAP_OP_LOOKUP;
        req.entry = random_entry();
      end else if (roll < lookup_percent + (100 - lookup_percent) / 2) begin
        req.op = MAP_OP_COMMIT;
        req.entry = random_entry();
      end else if (roll < lookup_percent + (100 - lookup_percent) * 3 / 5) begin
        req.op = MAP_OP_ZERO;
        req.entry = random_entry();
      end else begin
        req.op = MAP_OP_POISON;
        req.entry = ($urandom_range(1) == 0) ? model[req.page] : random_entry();
      end
      offer(req);
      next_id = (next_id + 1) % IDS;
    end
    idle();
  endtask

  // Inputs change at the falling edge and the handshake is seen by the
  // monitor at the rising edge
  logic taken;

  always @(posedge clk) begin
    if (rst_n && haz_map_req_valid && map_haz_req_ready) begin
      accept(haz_map_req, cycle);
      taken = 1'b1;
    end
  end

  task automatic offer(input map_req_t req);
    haz_map_req_valid = 1'b1;
    haz_map_req = req;
    taken = 1'b0;
    do begin
      @(negedge clk);
    end while (!taken);
  endtask

  task automatic idle();
    haz_map_req_valid = 1'b0;
  endtask

  // The model changes at acceptance, which is the request's place in order
  task automatic accept(input map_req_t req, input longint unsigned offered);
    map_entry_t old_entry;
    logic location;
    old_entry = model[req.page];
    exp_valid[req.id] = 1'b1;
    exp_pending[req.id] = 1'b0;
    exp_op[req.id] = req.op;
    exp_page[req.id] = req.page;
    exp_entry[req.id] = old_entry;
    exp_time[req.id] = offered;
    location = (old_entry.mode != MODE_ZERO) && (old_entry.sub == req.entry.sub) &&
        (old_entry.start_stripe == req.entry.start_stripe);
    case (req.op)
      MAP_OP_COMMIT: begin
        model[req.page] = req.entry;
        exp_applied[req.id] = 1'b1;
      end
      MAP_OP_ZERO: begin
        model[req.page] = '0;
        exp_applied[req.id] = 1'b1;
      end
      MAP_OP_POISON: begin
        exp_applied[req.id] = location;
        if (location && old_entry.mode != MODE_RAW) begin
          model[req.page].poison = 1'b1;
        end
      end
      default: begin
        exp_applied[req.id] = 1'b0;
      end
    endcase
    requests_accepted++;
    if (req.page / 4 == trace_line || req.id == trace_id) begin
      $display("trace %0d: accept id %0d op %0d page %0d old %032x new %032x", cycle, req.id,
               req.op, req.page, old_entry, model[req.page]);
    end
  endtask

  task automatic drain(input int unsigned limit);
    int unsigned waited;
    waited = 0;
    while (count_outstanding() != 0 && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check_stuck();
  endtask

  task automatic apply_reset(input int unsigned hold);
    rst_n <= 1'b0;
    haz_map_req_valid = 1'b0;
    repeat (hold) @(posedge clk);
    for (int id = 0; id < IDS; id++) begin
      if (exp_valid[id]) dropped_at_reset++;
      exp_valid[id] = 1'b0;
    end
    model_from_dram();
    rst_n <= 1'b1;
  endtask

  task automatic lookup_page(input page_t page);
    map_req_t req;
    while (exp_valid[next_id]) begin
      haz_map_req_valid = 1'b0;
      @(negedge clk);
    end
    req = '0;
    req.op = MAP_OP_LOOKUP;
    req.id = map_id_t'(next_id);
    req.page = page;
    offer(req);
    next_id = (next_id + 1) % IDS;
  endtask

  task automatic commit_page(input page_t page, input map_entry_t entry);
    map_req_t req;
    while (exp_valid[next_id]) begin
      haz_map_req_valid = 1'b0;
      @(negedge clk);
    end
    req = '0;
    req.op = MAP_OP_COMMIT;
    req.id = map_id_t'(next_id);
    req.page = page;
    req.entry = entry;
    offer(req);
    next_id = (next_id + 1) % IDS;
  endtask

  task automatic sweep();
    @(negedge clk);
    for (int unsigned page = 0; page < PAGES; page++) begin
      lookup_page(page_t'(page));
    end
    idle();
    drain(20000);
  endtask

  string table_path;
  longint unsigned release_cycle;
  int unsigned trace_line = LINES;
  int unsigned trace_id = IDS;

  initial begin
    errors = 0;
    cycle = 0;
    next_id = 0;
    dropped_at_reset = 0;
    corrupt_armed = 1'b0;
    corrupt_line = LINES;
    corrupt_mask = '0;
    corrected_events = 0;
    read_ready_percent = 70;
    write_ready_percent = 60;
    latency_min = 4;
    latency_span = 20;
    write_delay_min = 1;
    pick = PICK_ANY;
    for (int id = 0; id < IDS; id++) begin
      exp_valid[id] = 1'b0;
    end
    void'($value$plusargs("trace_line=%d", trace_line));
    void'($value$plusargs("trace_id=%d", trace_id));
    if (!$value$plusargs("table=%s", table_path)) table_path = "build/map/table.hex";
    if (!$value$plusargs("writes=%s", write_log_path)) write_log_path = "build/map/writes.txt";
    $readmemh(table_path, dram);
    write_log = $fopen(write_log_path, "w");
    model_from_dram();

    // A falling edge on rst_n, so the asynchronous reset takes effect at once
    rst_n = 1'b1;
    haz_map_req_valid = 1'b0;
    haz_map_req = '0;
    scan_start = 1'b0;
    scan_mode = MAP_SCAN_FLUSH;
    #1 rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    release_cycle = cycle;

    // Offered from the first cycle after reset, accepted once the tags are clear
    drive(1, 0, 100);
    $display("map: first request accepted %0d cycles after reset (tag clear takes %0d)",
             cycle - release_cycle, SETS);
    wait (map_top_ready);

    $display("map: phase random pages");
    drive(3000, 20, 60);
    drain(20000);

    $display("map: phase set thrash");
    pick = PICK_THRASH;
    drive(4000, 10, 50);
    drain(20000);

    $display("map: phase hot lines, slow stripe port");
    pick = PICK_HOT;
    read_ready_percent = 30;
    write_ready_percent = 20;
    drive(2000, 0, 70);
    drain(20000);

    $display("map: phase set thrash, write port nearly stalled");
    pick = PICK_THRASH;
    read_ready_percent = 80;
    write_ready_percent = 3;
    drive(1500, 0, 60);
    drain(20000);

    $display("map: phase set thrash, write-backs held in the subchannel");
    write_ready_percent = 90;
    write_delay_min = 300;
    drive(1500, 0, 40);
    drain(20000);
    pick = PICK_TIGHT;
    drive(1500, 0, 90);
    drain(20000);

    // Line 483 is evicted dirty, met in the buffer after its write has
    // gone to the subchannel, and evicted dirty again while that write is
    // still queued there
    $display("map: phase second eviction behind a queued write-back");
    write_delay_min = 1000;
    @(negedge clk);
    commit_page(page_t'(483 * 4), random_entry());
    for (int unsigned step = 31; step < 48; step++) lookup_page(page_t'((3 + SETS * step) * 4));
    idle();
    drain(5000);
    @(negedge clk);
    commit_page(page_t'(483 * 4 + 1), random_entry());
    for (int unsigned step = 48; step < 64; step++) lookup_page(page_t'((3 + SETS * step) * 4));
    idle();
    drain(5000);
    write_delay_min = 1;

    $display("map: phase MSHR full, long latency");
    pick = PICK_ANY;
    read_ready_percent = 90;
    write_ready_percent = 90;
    latency_min = 150;
    latency_span = 100;
    drive(1500, 0, 80);
    drain(20000);
    latency_min  = 4;
    latency_span = 20;

    $display("map: phase reset in mid-traffic");
    pick = PICK_THRASH;
    fork
      drive(100000, 0, 50);
      begin
        repeat (700) @(posedge clk);
      end
    join_any
    disable fork;
    apply_reset(3);
    wait (map_top_ready);

    // One failed device on a stripe is corrected blind, and the entries
    // found are the ones reedsolo encoded into the table
    $display("map: phase corrected stripes");
    for (int device = 0; device < 10; device++) begin
      corrupt_line  = 9 + 4 * device;
      corrupt_mask  = device_mask(10'(1) << device);
      corrupt_reads = 0;
      corrupt_armed = 1'b1;
      @(negedge clk);
      lookup_page(page_t'(corrupt_line * 4 + 2));
      idle();
      drain(2000);
      corrupt_armed = 1'b0;
      if (corrupt_reads != 1) begin
        fail($sformatf("device %0d: corrected stripe read %0d times", device, corrupt_reads));
      end
    end
    if (corrected_events != 10) begin
      fail($sformatf("%0d corrected stripe events, 10 expected", corrected_events));
    end
    if (error_events != 0) fail("a correctable stripe was reported uncorrectable");

    // Three failed devices are beyond the code, on the first read and on
    // the second
    $display("map: phase uncorrectable stripe");
    corrupt_line  = 5;
    corrupt_mask  = device_mask(10'b01_0010_0010);
    corrupt_reads = 0;
    corrupt_armed = 1'b1;
    for (int entry = 0; entry < MAP_ENTRIES_PER_STRIPE; entry++) begin
      model[corrupt_line*4+entry] = '0;
      model[corrupt_line*4+entry].poison = 1'b1;
    end
    @(negedge clk);
    lookup_page(page_t'(corrupt_line * 4 + 1));
    idle();
    drain(2000);
    corrupt_armed = 1'b0;
    if (corrupt_reads != 2)
      fail($sformatf("uncorrectable stripe read %0d times, 2 expected", corrupt_reads));
    pick = PICK_HOT;
    drive(1500, 10, 60);
    drain(20000);

    $display("map: phase thrash after reset");
    pick = PICK_THRASH;
    drive(3000, 5, 40);
    drain(20000);

    $display("map: phase flush on a quiet cache, then both scans under traffic");
    pick = PICK_THRASH;
    drive(2000, 5, 40);
    drain(20000);
    run_scan(MAP_SCAN_FLUSH);
    drain(20000);
    check_flushed();
    fork
      drive(3000, 5, 40);
      begin
        run_scan(MAP_SCAN_FLUSH);
        run_scan(MAP_SCAN_INVALIDATE);
      end
    join
    drain(20000);
    run_scan(MAP_SCAN_INVALIDATE);
    $display("map: flush scan %0d cycles, invalidate scan %0d cycles over %0d sets",
             scan_cycles[0], scan_cycles[1], SETS);

    $display("map: final sweep of every page");
    sweep();
    $fclose(write_log);

    $display("map: requests %0d, final results %0d, pending results %0d", requests_accepted,
             finals_seen, pendings_seen);
    $display("map: stripe reads %0d, stripe writes %0d, write-back buffer hits %0d", stripe_reads,
             stripe_writes, wb_hits);
    $display("map: MSHRs in use at most %0d of %0d, cycles refused with all MSHRs taken %0d",
             max_mshrs, MAP_MSHRS, mshr_full_cycles);
    $display("map: write-back entries in use at most %0d of %0d", max_wb, MAP_WB_DEPTH);
    $display(
        "map: unsent write-backs dropped after a buffer hit %0d, cycles a write-back waited for an older one %0d",
        wb_cancels, wb_held_cycles);
    $display("map: replayed requests %0d, waiter slots in use at most %0d of %0d", replays,
             max_waiters, MAP_WAITERS);
    $display("map: hit result latency %0d cycles (%0d expected), longest miss %0d cycles",
             hit_latency_max, MAP_RESULT_LATENCY, pending_latency_max);
    $display("map: corrected stripe events %0d (10 expected), uncorrectable %0d (1 expected)",
             corrected_events, error_events);
    $display("map: requests cut off by the reset %0d", dropped_at_reset);
    $display("map: rival decoder requests %0d, longest walker wait for the decoder %0d cycles",
             rival_sent, map_wait_max);
    if (map_wait_max == 0) fail("the walker never waited for the shared decoder");
    if (requests_accepted != finals_seen + dropped_at_reset) begin
      fail("a request got no final result");
    end
    if (error_events != 1) fail("expected exactly one uncorrectable stripe event");
    if (max_mshrs != MAP_MSHRS) fail("the MSHRs never filled");
    if (wb_hits == 0) fail("no request met its line in the write-back buffer");
    if (hit_latency_max != MAP_RESULT_LATENCY)
      fail("hit latency differs from the documented figure");
    if (errors == 0) begin
      $display("PASS rga_map_tb");
    end else begin
      $display("FAIL rga_map_tb with %0d errors", errors);
    end
    $finish;
  end

endmodule
