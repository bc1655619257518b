// Slab allocator unit test
module rga_alloc_tb;
  import rga_pkg::*;
  import rga_chan_pkg::*;
  import rga_alloc_pkg::*;

  localparam rga_cfg_t CFG = CFG_REDUCED;
  localparam int unsigned SUBS = CFG.subchannels;
  localparam int unsigned BASE = 100;
  localparam int unsigned AREA = 1200;
  localparam int unsigned LIMIT = BASE + AREA;
  localparam int unsigned LOW_WATER = 200;
  localparam int unsigned RAISE = 30;
  localparam int unsigned READERS = 12;
  localparam int unsigned RELEASE_SETTLE = 200;
  localparam longint WATCHDOG_CYCLES = 600000;
  localparam int unsigned STALL_LIMIT = 3000;

  logic clk;
  logic rst_n;
  logic enc_alloc_req_valid;
  logic enc_alloc_req_ready;
  slab_req_t enc_alloc_req;
  logic alloc_enc_grant_valid;
  logic alloc_enc_grant_ready;
  slab_grant_t alloc_enc_grant;
  logic commit_alloc_free_valid;
  logic commit_alloc_free_ready;
  slab_free_t commit_alloc_free;
  logic reader_alloc_enter;
  epoch_t alloc_reader_epoch;
  logic reader_alloc_leave;
  epoch_t reader_alloc_leave_epoch;
  logic [SUBS-1:0] alloc_chan_read_valid;
  logic [SUBS-1:0] alloc_chan_read_ready;
  chan_meta_read_t [SUBS-1:0] alloc_chan_read;
  logic [SUBS-1:0] chan_alloc_rsp_valid;
  logic [SUBS-1:0] chan_alloc_rsp_ready;
  chan_meta_rsp_t [SUBS-1:0] chan_alloc_rsp;
  logic [SUBS-1:0] alloc_chan_write_valid;
  logic [SUBS-1:0] alloc_chan_write_ready;
  stripe_write_t [SUBS-1:0] alloc_chan_write;
  logic csr_alloc_init;
  stripe_addr_t [SUBS-1:0] csr_alloc_base;
  stripe_addr_t [SUBS-1:0] csr_alloc_limit;
  free_count_t csr_alloc_low_water;
  logic alloc_csr_busy;
  free_count_t [SUBS-1:0] alloc_csr_free_stripes;
  logic alloc_csr_capacity_low;
  logic alloc_csr_node_valid;
  node_event_t alloc_csr_node;
  logic alloc_csr_list_error;

  // Shared RS decoder with a rival requester beside the node check
  localparam int unsigned RS_USERS = 2;
  localparam int unsigned RS_NODE = 0;
  localparam int unsigned RS_RIVAL = 1;

  logic [RS_USERS-1:0] user_rsdec_valid;
  logic [RS_USERS-1:0] rsdec_user_ready;
  rga_integ_pkg::rs_request_t [RS_USERS-1:0] user_rsdec_request;
  logic [RS_USERS-1:0] rsdec_user_valid;
  rga_integ_pkg::rs_result_t rsdec_user_result;
  int unsigned rival_sent;
  int unsigned rival_received;
  int unsigned node_wait;
  int unsigned node_wait_max;
  int unsigned node_decodes;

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

  // Longest wait of a node for the decoder
  always @(posedge clk) begin
    if (rst_n && rsdec_user_valid[RS_NODE]) node_decodes++;
    if (!rst_n || !rsdec.slot_valid_q[RS_NODE] || rsdec.slot_grant[RS_NODE]) begin
      node_wait = 0;
    end else begin
      node_wait++;
      if (node_wait > node_wait_max) node_wait_max = node_wait;
    end
  end

  rga_alloc #(
      .CFG(CFG)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .enc_alloc_req_valid(enc_alloc_req_valid),
      .enc_alloc_req_ready(enc_alloc_req_ready),
      .enc_alloc_req(enc_alloc_req),
      .alloc_enc_grant_valid(alloc_enc_grant_valid),
      .alloc_enc_grant_ready(alloc_enc_grant_ready),
      .alloc_enc_grant(alloc_enc_grant),
      .commit_alloc_free_valid(commit_alloc_free_valid),
      .commit_alloc_free_ready(commit_alloc_free_ready),
      .commit_alloc_free(commit_alloc_free),
      .reader_alloc_enter(reader_alloc_enter),
      .alloc_reader_epoch(alloc_reader_epoch),
      .reader_alloc_leave(reader_alloc_leave),
      .reader_alloc_leave_epoch(reader_alloc_leave_epoch),
      .alloc_chan_read_valid(alloc_chan_read_valid),
      .alloc_chan_read_ready(alloc_chan_read_ready),
      .alloc_chan_read(alloc_chan_read),
      .chan_alloc_rsp_valid(chan_alloc_rsp_valid),
      .chan_alloc_rsp_ready(chan_alloc_rsp_ready),
      .chan_alloc_rsp(chan_alloc_rsp),
      .alloc_chan_write_valid(alloc_chan_write_valid),
      .alloc_chan_write_ready(alloc_chan_write_ready),
      .alloc_chan_write(alloc_chan_write),
      .csr_alloc_init(csr_alloc_init),
      .csr_alloc_base(csr_alloc_base),
      .csr_alloc_limit(csr_alloc_limit),
      .csr_alloc_low_water(csr_alloc_low_water),
      .alloc_csr_busy(alloc_csr_busy),
      .alloc_csr_free_stripes(alloc_csr_free_stripes),
      .alloc_csr_capacity_low(alloc_csr_capacity_low),
      .alloc_csr_node_valid(alloc_csr_node_valid),
      .alloc_csr_node(alloc_csr_node),
      .alloc_csr_list_error(alloc_csr_list_error),
      .alloc_rsdec_valid(user_rsdec_valid[RS_NODE]),
      .rsdec_alloc_ready(rsdec_user_ready[RS_NODE]),
      .alloc_rsdec_request(user_rsdec_request[RS_NODE]),
      .rsdec_alloc_valid(rsdec_user_valid[RS_NODE]),
      .rsdec_alloc_result(rsdec_user_result)
  );

  // Reference state
  typedef struct {
    int sub;
    int start;
    int slab_class;
  } slab_t;

  typedef struct {
    slab_t slab;
    int readers[$];
    longint free_cycle;
  } freed_t;

  int owner[SUBS][LIMIT + RAISE];
  int area_limit[SUBS];
  bit area_open;
  slab_t live[$];
  freed_t freed[$];
  int fresh_end[SUBS];
  bit reader_active[READERS];
  epoch_t reader_epoch[READERS];
  int reader_serial[READERS];
  int next_serial;
  stripe_data_t dram[SUBS][stripe_addr_t];
  chan_meta_rsp_t rsp_queue[SUBS][$];
  longint rsp_due[SUBS][$];

  longint cycle;
  longint last_progress;
  int unsigned errors;
  int unsigned checks;
  int unsigned grants;
  int unsigned refusals;
  int unsigned spills;
  int unsigned refills;
  int unsigned next_owner;
  int unsigned request_class;
  bit request_auto;
  int unsigned free_rate;
  int unsigned reader_rate;
  int unsigned ready_rate;
  bit last_granted;
  bit last_seen;
  bit low_expected;
  bit low_expected_valid;

  // Damaged node reads
  int unsigned corrupt_devices;
  bit corrupt_target_valid;
  int corrupt_target_sub;
  stripe_addr_t corrupt_target;
  int unsigned corrupt_reads;
  int unsigned corrected_events;
  int unsigned uncorrectable_events;
  logic [9:0] damaged_devices;
  int damaged_sub;
  stripe_addr_t damaged_addr;
  int write_log;

  function automatic stripe_data_t device_mask(input int unsigned count);
    stripe_data_t mask;
    logic [9:0] devices;
    mask = '0;
    devices = '0;
    while ($countones(devices) < count) devices[$urandom_range(9)] = 1'b1;
    damaged_devices = devices;
    for (int device = 0; device < 10; device++) begin
      if (devices[device]) begin
        for (int b = 0; b < 8; b++) mask[8*(8*device+b)+:8] = 8'($urandom_range(255, 1));
      end
    end
    return mask;
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  // A node event names the damaged stripe, and a corrected one its device
  function automatic void check_node_event();
    checks++;
    if (alloc_csr_node.uncorrectable) begin
      uncorrectable_events++;
      if (!corrupt_target_valid || (int'(alloc_csr_node.sub) != corrupt_target_sub) ||
          (alloc_csr_node.stripe != corrupt_target)) begin
        fail($sformatf(
             "uncorrectable node event for %0d:%0d", alloc_csr_node.sub, alloc_csr_node.stripe));
      end
      return;
    end
    corrected_events++;
    if ((int'(alloc_csr_node.sub) != damaged_sub) || (alloc_csr_node.stripe != damaged_addr)) begin
      fail($sformatf(
           "corrected node event for %0d:%0d, node %0d:%0d was damaged",
           alloc_csr_node.sub,
           alloc_csr_node.stripe,
           damaged_sub,
           damaged_addr
           ));
    end
    if (!alloc_csr_node.device_valid || !damaged_devices[alloc_csr_node.device]) begin
      fail($sformatf(
           "corrected node event names device %0d (valid %0b), devices %b damaged",
           alloc_csr_node.device,
           alloc_csr_node.device_valid,
           damaged_devices
           ));
    end
  endfunction

  function automatic bit reader_serial_active(int serial);
    for (int r = 0; r < READERS; r++)
    if (reader_active[r] && reader_serial[r] == serial) return 1'b1;
    return 1'b0;
  endfunction

  // A freed slab may come back only once every reader active at its free has left
  function automatic void check_grant(slab_grant_t grant, int slab_class);
    slab_t slab;
    checks++;
    last_seen = 1'b1;
    last_granted = grant.granted;
    if (!grant.granted) begin
      refusals++;
      return;
    end
    grants++;
    slab.sub = int'(grant.sub);
    slab.start = int'(grant.start_stripe);
    slab.slab_class = slab_class;
    if (int'(grant.slab_class) != slab_class) fail("grant class differs from request");
    if (slab.sub >= SUBS || slab.start < BASE || slab.start + slab_class > area_limit[slab.sub]) begin
      fail($sformatf("grant outside the slab area: sub %0d start %0d", slab.sub, slab.start));
      return;
    end
    for (int s = slab.start; s < slab.start + slab_class; s++) begin
      if (owner[slab.sub][s] != 0) begin
        fail($sformatf("stripe %0d of sub %0d allocated twice", s, slab.sub));
        break;
      end
    end
    for (int i = freed.size() - 1; i >= 0; i--) begin
      if (freed[i].slab.sub == slab.sub && freed[i].slab.start < slab.start + slab_class &&
          slab.start < freed[i].slab.start + freed[i].slab.slab_class) begin
        foreach (freed[i].readers[r]) begin
          if (reader_serial_active(freed[i].readers[r])) begin
            fail("slab reused while an old reader is active");
          end
        end
        freed.delete(i);
      end
    end
    next_owner++;
    for (int s = slab.start; s < slab.start + slab_class; s++) owner[slab.sub][s] = next_owner;
    if (slab.start + slab_class > fresh_end[slab.sub])
      fresh_end[slab.sub] = slab.start + slab_class;
    live.push_back(slab);
    last_progress = cycle;
  endfunction

  function automatic void note_free(slab_free_t slab_free);
    freed_t entry;
    entry.slab.sub = int'(slab_free.sub);
    entry.slab.start = int'(slab_free.start_stripe);
    entry.slab.slab_class = int'(slab_free.slab_class);
    for (int r = 0; r < READERS; r++)
    if (reader_active[r]) entry.readers.push_back(reader_serial[r]);
    entry.free_cycle = cycle;
    for (int s = entry.slab.start; s < entry.slab.start + entry.slab.slab_class; s++) begin
      owner[entry.slab.sub][s] = 0;
    end
    freed.push_back(entry);
    last_progress = cycle;
  endfunction

  // A refusal is wrong if fresh space or a settled free of that class exists
  function automatic void check_refusal(int slab_class);
    for (int sub = 0; sub < SUBS; sub++) begin
      if (area_limit[sub] - fresh_end[sub] >= slab_class)
        fail($sformatf("refused with fresh room in %0d", sub));
    end
    foreach (freed[i]) begin
      bit settled;
      settled = (cycle - freed[i].free_cycle) > RELEASE_SETTLE;
      foreach (freed[i].readers[r]) if (reader_serial_active(freed[i].readers[r])) settled = 1'b0;
      if (settled && freed[i].slab.slab_class == slab_class)
        fail("refused with a settled free slab");
    end
  endfunction

  function automatic void clear_reference();
    for (int sub = 0; sub < SUBS; sub++) begin
      for (int s = 0; s < LIMIT + RAISE; s++) owner[sub][s] = 0;
      fresh_end[sub] = BASE;
      rsp_queue[sub].delete();
      rsp_due[sub].delete();
    end
    live.delete();
    freed.delete();
    for (int r = 0; r < READERS; r++) reader_active[r] = 1'b0;
  endfunction

  // Driver and free-list memory
  int pending_class;
  longint reader_leave_block;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enc_alloc_req_valid <= 1'b0;
      alloc_enc_grant_ready <= 1'b0;
      commit_alloc_free_valid <= 1'b0;
      reader_alloc_enter <= 1'b0;
      reader_alloc_leave <= 1'b0;
      alloc_chan_read_ready <= '0;
      alloc_chan_write_ready <= '0;
      chan_alloc_rsp_valid <= '0;
      low_expected_valid = 1'b0;
    end else begin
      cycle++;

      // Handshakes of this edge
      if (enc_alloc_req_valid && enc_alloc_req_ready) begin
        check_grant(alloc_enc_grant, pending_class);
      end
      if (commit_alloc_free_valid && commit_alloc_free_ready) note_free(commit_alloc_free);
      if (alloc_csr_node_valid) check_node_event();
      if (reader_alloc_enter) begin
        for (int r = 0; r < READERS; r++) begin
          if (!reader_active[r]) begin
            reader_active[r] = 1'b1;
            reader_epoch[r]  = alloc_reader_epoch;
            next_serial++;
            reader_serial[r] = next_serial;
            break;
          end
        end
      end
      if (rst_n && low_expected_valid && alloc_csr_capacity_low != low_expected) begin
        fail($sformatf(
             "capacity-low flag %0b, expected %0b from the previous free counts",
             alloc_csr_capacity_low,
             low_expected
             ));
      end
      low_expected = 1'b0;
      for (int sub = 0; sub < SUBS; sub++) begin
        if (alloc_csr_free_stripes[sub] < csr_alloc_low_water) low_expected = 1'b1;
      end
      low_expected_valid = rst_n;
      for (int sub = 0; sub < SUBS; sub++) begin
        if (alloc_chan_write_valid[sub] && alloc_chan_write_ready[sub]) begin
          dram[sub][alloc_chan_write[sub].addr] = alloc_chan_write[sub].data;
          if (alloc_chan_write[sub].kind != JOB_FREELIST_WRITE) fail("free-list write kind");
          if (!alloc_chan_write[sub].last) fail("single-stripe free-list write without last");
          if (owner[sub][alloc_chan_write[sub].addr] != 0)
            fail("free-list node written into a live slab");
          if (write_log != 0) begin
            $fdisplay(write_log, "%0d %0d %0160h", sub, alloc_chan_write[sub].addr,
                      alloc_chan_write[sub].data);
          end
          spills++;
        end
        if (alloc_chan_read_valid[sub] && alloc_chan_read_ready[sub]) begin
          chan_meta_rsp_t rsp;
          rsp.id = alloc_chan_read[sub].id;
          rsp.data = dram[sub].exists(alloc_chan_read[sub].addr) ?
              dram[sub][alloc_chan_read[sub].addr] : '0;
          if (corrupt_devices == 1) begin
            rsp.data ^= device_mask(1);
            damaged_sub  = sub;
            damaged_addr = alloc_chan_read[sub].addr;
            corrupt_reads++;
          end else if (corrupt_devices != 0) begin
            if (!corrupt_target_valid) begin
              corrupt_target_valid = 1'b1;
              corrupt_target_sub = sub;
              corrupt_target = alloc_chan_read[sub].addr;
            end
            if ((corrupt_target_sub == sub) && (corrupt_target == alloc_chan_read[sub].addr)) begin
              rsp.data ^= device_mask(corrupt_devices);
              corrupt_reads++;
            end
          end
          rsp_queue[sub].push_back(rsp);
          rsp_due[sub].push_back(cycle + 20 + $urandom % 30);
          refills++;
        end
        if (chan_alloc_rsp_valid[sub] && chan_alloc_rsp_ready[sub]) begin
          void'(rsp_queue[sub].pop_front());
          void'(rsp_due[sub].pop_front());
        end
      end

      // Responses in order, no ready on the stripe side so none is withheld
      for (int sub = 0; sub < SUBS; sub++) begin
        chan_alloc_rsp_valid[sub] <= rsp_queue[sub].size() != 0 && rsp_due[sub][0] <= cycle + 1;
        if (rsp_queue[sub].size() != 0) chan_alloc_rsp[sub] <= rsp_queue[sub][0];
        alloc_chan_read_ready[sub]  <= chance(ready_rate);
        alloc_chan_write_ready[sub] <= chance(ready_rate);
      end

      // Requests
      if (!(enc_alloc_req_valid && !enc_alloc_req_ready)) begin
        enc_alloc_req_valid <= 1'b0;
        if (request_auto || request_class != 0) begin
          int slab_class;
          slab_class = request_auto ? 1 + $urandom % RAW_CLASS : int'(request_class);
          enc_alloc_req_valid <= 1'b1;
          enc_alloc_req <= '{slab_class: slab_class_t'(slab_class), page: page_t'($urandom)};
          pending_class = slab_class;
          if (!request_auto) request_class = 0;
        end
      end
      alloc_enc_grant_ready <= chance(ready_rate);

      // Frees of live slabs
      if (!(commit_alloc_free_valid && !commit_alloc_free_ready)) begin
        commit_alloc_free_valid <= 1'b0;
        if (live.size() != 0 && chance(free_rate)) begin
          int pick;
          pick = $urandom % live.size();
          commit_alloc_free_valid <= 1'b1;
          commit_alloc_free <= '{
              sub: sub_t'(live[pick].sub),
              start_stripe: stripe_addr_t'(live[pick].start),
              slab_class: slab_class_t'(live[pick].slab_class)
          };
          live.delete(pick);
        end
      end

      // Readers come and go
      reader_alloc_enter <= 1'b0;
      reader_alloc_leave <= 1'b0;
      if (chance(reader_rate)) begin
        int count;
        count = 0;
        for (int r = 0; r < READERS; r++) if (reader_active[r]) count++;
        if (count < READERS - 1) reader_alloc_enter <= 1'b1;
      end else if (chance(reader_rate) && cycle > reader_leave_block) begin
        for (int r = 0; r < READERS; r++) begin
          int pick;
          pick = (r + int'($urandom % READERS)) % READERS;
          if (reader_active[pick]) begin
            reader_alloc_leave <= 1'b1;
            reader_alloc_leave_epoch <= reader_epoch[pick];
            reader_active[pick] = 1'b0;
            break;
          end
        end
      end

      if (cycle - last_progress > STALL_LIMIT && (enc_alloc_req_valid || commit_alloc_free_valid)) begin
        fail($sformatf(
             "no progress with a request waiting, state %0d count %0d step %0d",
             dut.state_q,
             dut.current_count,
             dut.step_q
             ));
        last_progress = cycle;
      end
      if (cycle > WATCHDOG_CYCLES) begin
        $display("ERROR watchdog expired at cycle %0d", cycle);
        $display("FAIL rga_alloc_tb");
        $finish;
      end
    end
  end

  task automatic request(int slab_class);
    last_seen = 1'b0;
    request_class = slab_class;
    while (!last_seen) @(posedge clk);
  endtask

  task automatic free_all();
    free_rate = 100;
    while (live.size() != 0 || commit_alloc_free_valid) @(posedge clk);
    free_rate = 0;
  endtask

  task automatic drain_readers();
    reader_rate = 0;
    repeat (5) @(posedge clk);
    for (int r = 0; r < READERS; r++) begin
      if (reader_active[r]) begin
        @(negedge clk);
        reader_alloc_leave = 1'b1;
        reader_alloc_leave_epoch = reader_epoch[r];
        reader_active[r] = 1'b0;
        @(negedge clk);
        reader_alloc_leave = 1'b0;
      end
    end
  endtask

  // Fill one class until the allocator refuses, returning the grant count
  task automatic exhaust(int slab_class, output int count);
    count = 0;
    forever begin
      request(slab_class);
      if (!last_granted) break;
      count++;
    end
  endtask

  task automatic check_counters(string where);
    for (int sub = 0; sub < SUBS; sub++) begin
      longint expect_free;
      expect_free = 0;
      if (area_open && area_limit[sub] > BASE) begin
        expect_free = area_limit[sub] - BASE;
        foreach (live[i]) if (live[i].sub == sub) expect_free -= live[i].slab_class;
      end
      if (longint'(alloc_csr_free_stripes[sub]) != expect_free) begin
        fail($sformatf(
             "%s: free stripes of sub %0d are %0d, expected %0d",
             where,
             sub,
             alloc_csr_free_stripes[sub],
             expect_free
             ));
      end
    end
  endtask

  task automatic apply_reset();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    clear_reference();
    area_open = 1'b0;
    rst_n = 1'b1;
    while (alloc_csr_busy) @(posedge clk);
  endtask

  task automatic init_command();
    csr_alloc_init = 1'b1;
    @(posedge clk);
    csr_alloc_init = 1'b0;
    repeat (2) @(posedge clk);
    while (alloc_csr_busy) @(posedge clk);
    clear_reference();
    area_open = 1'b1;
  endtask

  // Set every limit and let the area and raise stages settle
  task automatic set_limits(int limit);
    for (int sub = 0; sub < SUBS; sub++) begin
      csr_alloc_limit[sub] = limit;
      area_limit[sub] = limit;
    end
    repeat (5) @(posedge clk);
  endtask

  initial begin
    int count;
    int first_count;
    csr_alloc_init = 1'b0;
    for (int sub = 0; sub < SUBS; sub++) begin
      csr_alloc_base[sub] = BASE;
      csr_alloc_limit[sub] = LIMIT;
      area_limit[sub] = LIMIT;
    end
    csr_alloc_low_water = LOW_WATER;
    corrupt_devices = 0;
    corrupt_target_valid = 1'b0;
    corrupt_reads = 0;
    corrected_events = 0;
    uncorrectable_events = 0;
    write_log = 0;
    begin
      string path;
      if ($value$plusargs("writes=%s", path)) write_log = $fopen(path, "w");
    end
    request_class = 0;
    request_auto = 1'b0;
    free_rate = 0;
    reader_rate = 0;
    ready_rate = 70;
    reader_leave_block = 0;
    reader_alloc_leave_epoch = '0;
    clear_reference();
    apply_reset();
    check_counters("after reset");

    // Limits written before the first init leave the counters at 0
    csr_alloc_limit[0] = BASE + 100;
    area_limit[0] = BASE + 100;
    csr_alloc_limit[1] = 5;
    area_limit[1] = 5;
    repeat (5) @(posedge clk);
    check_counters("after limits written before the first init");

    // Limits raised from below the base count only the part above it
    set_limits(0);
    init_command();
    check_counters("after init with limit 0");
    set_limits(BASE / 2);
    check_counters("after raising the limit to half the base");
    set_limits(BASE + RAISE);
    check_counters("after raising the limit past the base");
    set_limits(LIMIT);
    check_counters("after raising the limit to the test area");

    // Exhaustion, then recovery through spills and refills
    exhaust(3, first_count);
    check_refusal(3);
    $display("class 3: %0d slabs before refusal (area %0d stripes in %0d subchannels)",
             first_count, AREA, SUBS);
    if (first_count != SUBS * (AREA / 3)) fail("class 3 did not fill the slab area");
    if (!alloc_csr_capacity_low) fail("capacity-low flag not raised when full");

    // A limit raised after init adds fresh space and free stripes
    csr_alloc_limit[0] = LIMIT + RAISE;
    area_limit[0] = LIMIT + RAISE;
    repeat (3) @(posedge clk);
    check_counters("after raising a limit");
    exhaust(3, count);
    $display("class 3 after raising the limit of subchannel 0 by %0d: %0d more slabs", RAISE,
             count);
    if (count != RAISE / 3) fail("raised limit did not add its slabs");
    first_count += count;
    free_all();
    repeat (RELEASE_SETTLE) @(posedge clk);
    check_counters("after freeing everything");
    exhaust(3, count);
    $display("class 3 again: %0d slabs through %0d free-list writes and %0d reads", count, spills,
             refills);
    if (count != first_count) fail("freed class-3 slabs were not all recovered");
    if (spills == 0 || refills == 0) fail("no spill or refill under pressure");
    free_all();
    repeat (RELEASE_SETTLE) @(posedge clk);

    // A large class cannot use class-3 slabs, so it is refused until a reset
    request(65);
    if (last_granted) fail("class 65 granted from a fragmented area");
    else check_refusal(65);

    // Nodes with one failed device are corrected on refill, and every slab
    // comes back
    init_command();
    exhaust(3, first_count);
    free_all();
    repeat (RELEASE_SETTLE) @(posedge clk);
    corrupt_reads = 0;
    corrected_events = 0;
    corrupt_devices = 1;
    exhaust(3, count);
    corrupt_devices = 0;
    $display(
        "class 3 with one failed device on every node read: %0d of %0d slabs, %0d nodes corrected",
        count, first_count, corrected_events);
    if (count != first_count) fail("slabs lost behind corrected nodes");
    if (corrupt_reads == 0 || corrected_events != corrupt_reads) begin
      fail($sformatf("%0d corrected nodes for %0d damaged reads", corrected_events, corrupt_reads));
    end
    if (alloc_csr_list_error) fail("a correctable node ended its list");
    if (uncorrectable_events != 0) fail("a correctable node was reported uncorrectable");
    free_all();
    repeat (RELEASE_SETTLE) @(posedge clk);

    // A node with three failed devices is read twice and then ends its list,
    // and no slab it names is handed out
    corrupt_reads = 0;
    corrupt_target_valid = 1'b0;
    corrupt_devices = 3;
    exhaust(3, count);
    corrupt_devices = 0;
    $display("class 3 behind an uncorrectable node: %0d of %0d slabs, node read %0d times", count,
             first_count, corrupt_reads);
    if (!alloc_csr_list_error) fail("an uncorrectable node raised no list error");
    if (corrupt_reads != 2)
      fail($sformatf("uncorrectable node read %0d times, 2 expected", corrupt_reads));
    if (uncorrectable_events != 1) begin
      fail($sformatf("%0d uncorrectable node events, 1 expected", uncorrectable_events));
    end
    if (count >= first_count) fail("slabs of an uncorrectable node were handed out");
    free_all();
    repeat (RELEASE_SETTLE) @(posedge clk);

    // Deferred free against readers
    init_command();
    exhaust(20, count);
    reader_rate = 40;
    reader_leave_block = cycle + 400;
    repeat (50) @(posedge clk);
    reader_rate = 0;
    free_rate   = 100;
    while (live.size() > count - 10) @(posedge clk);
    free_rate = 0;
    while (commit_alloc_free_valid) @(posedge clk);
    repeat (RELEASE_SETTLE) @(posedge clk);
    request(20);
    if (last_granted) fail("slab reused while its readers are still active");
    drain_readers();
    repeat (RELEASE_SETTLE) @(posedge clk);
    request(20);
    if (!last_granted) fail("slab not released after its readers left");
    free_all();
    repeat (RELEASE_SETTLE) @(posedge clk);

    // Random classes, frees and readers, with a reset in mid-traffic
    init_command();
    reader_rate = 30;
    free_rate = 3;
    request_auto = 1'b1;
    repeat (30000) @(posedge clk);
    apply_reset();
    request_auto = 1'b0;
    drain_readers();
    init_command();
    reader_rate  = 30;
    request_auto = 1'b1;
    repeat (30000) @(posedge clk);
    request_auto = 1'b0;
    repeat (20) @(posedge clk);
    drain_readers();
    free_all();
    repeat (RELEASE_SETTLE) @(posedge clk);
    check_counters("after random traffic");

    $display("grants %0d, refusals %0d, free-list writes %0d, reads %0d", grants, refusals, spills,
             refills);
    $display("node decodes %0d, rival decoder requests %0d, longest node wait for the decoder %0d",
             node_decodes, rival_sent, node_wait_max);
    if (node_wait_max == 0) fail("no node ever waited for the shared decoder");
    if (write_log != 0) $fclose(write_log);
    if (alloc_csr_list_error) fail("free-list node check failed");
    if (errors == 0) $display("PASS rga_alloc_tb: %0d checks", checks);
    else $display("FAIL rga_alloc_tb: %0d errors, %0d checks", errors, checks);
    $finish;
  end

endmodule
