// Subchannel scheduler unit test
module rga_chan_tb;
  import rga_pkg::*;
  import rga_chan_pkg::*;

  localparam int unsigned LATENCY = 40;
  localparam int unsigned LONG_LATENCY = 120;
  localparam int unsigned JITTER = 12;
  localparam int unsigned ADDR_SPACE = 384;
  localparam longint WATCHDOG_CYCLES = 300000;
  localparam int unsigned STALL_LIMIT = 4000;
  localparam int unsigned ERR_PATH_BOUND = LATENCY + JITTER + 64;
  localparam real PORT_RATE = 8.0 / 9.0;
  localparam int unsigned ECC_KEY = 1000;
  localparam int unsigned META_KEY = 2000;

  logic clk;
  logic rst_n;

  logic disp_chan_job_valid;
  logic disp_chan_job_ready;
  read_job_t disp_chan_job;
  logic integ_chan_ecc_valid;
  logic integ_chan_ecc_ready;
  chan_ecc_req_t integ_chan_ecc_req;
  logic map_chan_read_valid;
  logic map_chan_read_ready;
  chan_meta_read_t map_chan_read;
  logic map_chan_write_valid;
  logic map_chan_write_ready;
  stripe_write_t map_chan_write;
  logic alloc_chan_read_valid;
  logic alloc_chan_read_ready;
  chan_meta_read_t alloc_chan_read;
  logic alloc_chan_write_valid;
  logic alloc_chan_write_ready;
  stripe_write_t alloc_chan_write;
  logic integ_chan_write_valid;
  logic integ_chan_write_ready;
  stripe_write_t integ_chan_write;
  logic scrub_chan_job_valid;
  logic scrub_chan_job_ready;
  read_job_t scrub_chan_job;
  logic scrub_chan_write_valid;
  logic scrub_chan_write_ready;
  stripe_write_t scrub_chan_write;
  logic stripe_cmd_valid;
  logic stripe_cmd_ready;
  stripe_cmd_t stripe_cmd;
  stripe_data_t stripe_cmd_wdata;
  logic stripe_rsp_valid;
  stripe_rsp_t stripe_rsp;
  logic chan_integ_valid;
  logic chan_integ_ready;
  stripe_beat_t chan_integ_beat;
  read_job_t chan_integ_job;
  logic chan_integ_ecc_valid;
  logic chan_integ_ecc_ready;
  stripe_beat_t chan_integ_ecc_beat;
  chan_ecc_req_t chan_integ_ecc_job;
  logic chan_map_rsp_valid;
  logic chan_map_rsp_ready;
  chan_meta_rsp_t chan_map_rsp;
  logic chan_alloc_rsp_valid;
  logic chan_alloc_rsp_ready;
  chan_meta_rsp_t chan_alloc_rsp;
  logic chan_write_done_valid;
  chan_write_done_t chan_write_done;

  rga_chan dut (
      .clk(clk),
      .rst_n(rst_n),
      .disp_chan_job_valid(disp_chan_job_valid),
      .disp_chan_job_ready(disp_chan_job_ready),
      .disp_chan_job(disp_chan_job),
      .integ_chan_ecc_valid(integ_chan_ecc_valid),
      .integ_chan_ecc_ready(integ_chan_ecc_ready),
      .integ_chan_ecc_req(integ_chan_ecc_req),
      .map_chan_read_valid(map_chan_read_valid),
      .map_chan_read_ready(map_chan_read_ready),
      .map_chan_read(map_chan_read),
      .map_chan_write_valid(map_chan_write_valid),
      .map_chan_write_ready(map_chan_write_ready),
      .map_chan_write(map_chan_write),
      .alloc_chan_read_valid(alloc_chan_read_valid),
      .alloc_chan_read_ready(alloc_chan_read_ready),
      .alloc_chan_read(alloc_chan_read),
      .alloc_chan_write_valid(alloc_chan_write_valid),
      .alloc_chan_write_ready(alloc_chan_write_ready),
      .alloc_chan_write(alloc_chan_write),
      .integ_chan_write_valid(integ_chan_write_valid),
      .integ_chan_write_ready(integ_chan_write_ready),
      .integ_chan_write(integ_chan_write),
      .scrub_chan_job_valid(scrub_chan_job_valid),
      .scrub_chan_job_ready(scrub_chan_job_ready),
      .scrub_chan_job(scrub_chan_job),
      .scrub_chan_write_valid(scrub_chan_write_valid),
      .scrub_chan_write_ready(scrub_chan_write_ready),
      .scrub_chan_write(scrub_chan_write),
      .stripe_cmd_valid(stripe_cmd_valid),
      .stripe_cmd_ready(stripe_cmd_ready),
      .stripe_cmd(stripe_cmd),
      .stripe_cmd_wdata(stripe_cmd_wdata),
      .stripe_rsp_valid(stripe_rsp_valid),
      .stripe_rsp(stripe_rsp),
      .chan_integ_valid(chan_integ_valid),
      .chan_integ_ready(chan_integ_ready),
      .chan_integ_beat(chan_integ_beat),
      .chan_integ_job(chan_integ_job),
      .chan_integ_ecc_valid(chan_integ_ecc_valid),
      .chan_integ_ecc_ready(chan_integ_ecc_ready),
      .chan_integ_ecc_beat(chan_integ_ecc_beat),
      .chan_integ_ecc_job(chan_integ_ecc_job),
      .chan_map_rsp_valid(chan_map_rsp_valid),
      .chan_map_rsp_ready(chan_map_rsp_ready),
      .chan_map_rsp(chan_map_rsp),
      .chan_alloc_rsp_valid(chan_alloc_rsp_valid),
      .chan_alloc_rsp_ready(chan_alloc_rsp_ready),
      .chan_alloc_rsp(chan_alloc_rsp),
      .chan_write_done_valid(chan_write_done_valid),
      .chan_write_done(chan_write_done)
  );

  rga_ddr5_model #(
      .LATENCY(LATENCY),
      .BANKS(16),
      .COLUMN_BITS(0),
      .CONFLICT_PENALTY(6),
      .BANK_BUSY(1),
      .JITTER(JITTER),
      .READY_PERCENT(100),
      .WRITE_QUEUE_DEPTH(32),
      .UNWRITTEN_ZERO(1'b0),
      .SUB(0),
      .SEED(5)
  ) memory (
      .clk(clk),
      .rst_n(rst_n),
      .stripe_cmd_valid(stripe_cmd_valid),
      .stripe_cmd_ready(stripe_cmd_ready),
      .stripe_cmd(stripe_cmd),
      .stripe_cmd_wdata(stripe_cmd_wdata),
      .stripe_rsp_valid(stripe_rsp_valid),
      .stripe_rsp(stripe_rsp)
  );

  // Traffic rates in percent per cycle, set by the phases
  int unsigned host_rate;
  int unsigned fill_rate;
  int unsigned scrub_rate;
  int unsigned ecc_rate;
  int unsigned map_read_rate;
  int unsigned alloc_read_rate;
  int unsigned write_rate;
  int unsigned integ_ready_rate;
  int unsigned ecc_ready_rate;
  int unsigned meta_ready_rate;
  int unsigned host_max_stripes;
  bit hold_host_output;
  bit host_only;

  // Reference state
  stripe_data_t golden[stripe_addr_t];
  int reads_pending[stripe_addr_t];
  int writes_presented[stripe_addr_t];
  stripe_addr_t expect_addr[int][$];
  stripe_data_t expect_data[int][$];
  int beats_done[int];
  longint accept_cycle[int];
  read_job_t job_sent[int];
  chan_ecc_req_t ecc_sent[int];
  int host_order[$];
  stripe_write_t write_order[$];
  stripe_write_t port_order[$];
  longint write_cycle[$];

  longint cycle;
  longint last_progress;
  int unsigned errors;
  int unsigned checks;
  int unsigned next_tag;
  int unsigned next_ecc_tag;
  int unsigned next_meta_id;
  longint write_wait_max;
  longint writes_measured;
  longint host_latency_max;
  longint ecc_latency_max;
  longint ecc_jobs_done;
  longint read_beats;
  longint port_reads;
  longint port_writes;
  int unsigned host_used_max;
  int unsigned bulk_used_max;
  int unsigned meta_used_max;
  int unsigned err_used_max;
  bit measure_writes;
  longint blocked_cycles;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Random helpers
  function automatic stripe_data_t random_data();
    stripe_data_t data;
    for (int i = 0; i < STRIPE_BITS / 32; i++) begin
      data[32*i+:32] = $urandom;
    end
    return data;
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  // Address locks: a read is never generated while a write to one of its
  // stripes is being offered, nor a write while a read of it is in flight
  function automatic bit range_readable(stripe_addr_t first, int count);
    for (int i = 0; i < count; i++) begin
      if (writes_presented.exists(first + i) && writes_presented[first+i] != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit writable(stripe_addr_t addr);
    return !(reads_pending.exists(addr) && reads_pending[addr] != 0);
  endfunction

  function automatic void lock_read(stripe_addr_t addr);
    if (!reads_pending.exists(addr)) reads_pending[addr] = 0;
    reads_pending[addr]++;
  endfunction

  function automatic void note_expect(int key, stripe_addr_t addr);
    expect_addr[key].push_back(addr);
    expect_data[key].push_back(golden[addr]);
  endfunction

  // Independent address rule for error-path fetches
  function automatic void ecc_stripes(chan_ecc_req_t req, ref stripe_addr_t list[$]);
    int data_count;
    int first;
    int last;
    list.delete();
    data_count = (64 * req.codewords + 79) / 80;
    if (req.fetch_data) begin
      first = (64 * req.codeword_first) / 80;
      last  = (64 * req.codeword_last + 63) / 80;
      for (int s = first; s <= last; s++) list.push_back(req.start_stripe + s);
    end
    if (req.fetch_ecc) begin
      first = data_count + (16 * req.codeword_first) / 80;
      last  = data_count + (16 * req.codeword_last) / 80;
      for (int s = first; s <= last; s++) list.push_back(req.start_stripe + s);
    end
  endfunction

  function automatic bit key_busy(int key);
    return expect_addr.exists(key) && expect_addr[key].size() != 0;
  endfunction

  // New items
  function automatic read_job_t make_job(job_kind_e kind, int max_stripes);
    read_job_t job;
    int count;
    job = '0;
    count = 1 + ($urandom % max_stripes);
    job.kind = kind;
    job.tag = read_tag_t'(next_tag);
    job.first_stripe = $urandom % (ADDR_SPACE - count);
    job.stripe_count = 7'(count);
    job.chunk_len = chunk_len_t'($urandom);
    job.deadline = deadline_t'($urandom);
    return job;
  endfunction

  function automatic chan_ecc_req_t make_ecc();
    chan_ecc_req_t req;
    req = '0;
    req.kind = chance(50) ? JOB_ECC_FETCH : JOB_RETRY;
    req.tag = read_tag_t'(next_ecc_tag);
    req.codewords = 7'(1 + $urandom % RAW_CODEWORDS);
    req.codeword_first = 7'($urandom % req.codewords);
    req.codeword_last = req.codeword_first + 7'($urandom % (req.codewords - req.codeword_first));
    req.fetch_ecc = chance(80);
    req.fetch_data = !req.fetch_ecc || chance(40);
    req.start_stripe = $urandom % (ADDR_SPACE - RAW_CLASS);
    return req;
  endfunction

  function automatic stripe_write_t make_write(job_kind_e kind);
    stripe_write_t write;
    write.kind = kind;
    write.addr = $urandom % ADDR_SPACE;
    write.data = random_data();
    write.last = chance(25);
    return write;
  endfunction

  // Acceptance bookkeeping
  function automatic void accept_job(read_job_t job);
    int key;
    key = int'(job.tag);
    if (expect_addr.exists(key) && expect_addr[key].size() != 0) fail("job tag reused");
    expect_addr[key] = {};
    expect_data[key] = {};
    for (int i = 0; i < int'(job.stripe_count); i++) note_expect(key, job.first_stripe + i);
    beats_done[key] = 0;
    accept_cycle[key] = cycle;
    job_sent[key] = job;
    if (job.kind == JOB_HOST_READ) host_order.push_back(key);
  endfunction

  function automatic void accept_ecc(chan_ecc_req_t req);
    int key;
    stripe_addr_t list[$];
    key = ECC_KEY + int'(req.tag);
    ecc_stripes(req, list);
    expect_addr[key] = {};
    expect_data[key] = {};
    foreach (list[i]) note_expect(key, list[i]);
    beats_done[key] = 0;
    accept_cycle[key] = cycle;
    ecc_sent[key] = req;
  endfunction

  function automatic void accept_meta(chan_meta_read_t read);
    int key;
    key = META_KEY + int'(read.id);
    expect_addr[key] = {};
    expect_data[key] = {};
    note_expect(key, read.addr);
    beats_done[key] = 0;
  endfunction

  function automatic void accept_write(stripe_write_t write);
    golden[write.addr] = write.data;
    writes_presented[write.addr]--;
    write_order.push_back(write);
    port_order.push_back(write);
    write_cycle.push_back(cycle);
  endfunction

  // Delivery checks
  function automatic void check_beat(int key, stripe_beat_t beat, string where);
    stripe_addr_t addr;
    checks++;
    if (!expect_addr.exists(key) || expect_addr[key].size() == 0) begin
      fail($sformatf("%s: beat for unknown job %0d", where, key));
      return;
    end
    addr = expect_addr[key].pop_front();
    if (beat.data !== expect_data[key].pop_front()) begin
      fail($sformatf("%s: job %0d stripe %0d data mismatch", where, key, addr));
    end
    if (beat.first !== (beats_done[key] == 0))
      fail($sformatf("%s: job %0d first flag", where, key));
    if (beat.last !== (expect_addr[key].size() == 0)) begin
      fail($sformatf("%s: job %0d last flag", where, key));
    end
    beats_done[key]++;
    reads_pending[addr]--;
    read_beats++;
    last_progress = cycle;
  endfunction

  // Clear everything in flight at reset; the memory keeps what its port took
  function automatic void flush_reference();
    expect_addr.delete();
    expect_data.delete();
    beats_done.delete();
    accept_cycle.delete();
    job_sent.delete();
    ecc_sent.delete();
    host_order.delete();
    write_order.delete();
    port_order.delete();
    write_cycle.delete();
    reads_pending.delete();
    writes_presented.delete();
    for (int addr = 0; addr < ADDR_SPACE; addr++) begin
      golden[addr] = memory.backdoor_read(stripe_addr_t'(addr));
    end
  endfunction

  function automatic int outstanding();
    int total;
    total = 0;
    foreach (expect_addr[key]) total += expect_addr[key].size();
    return total + write_order.size();
  endfunction

  // One process samples every handshake of the cycle, then drives the next
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disp_chan_job_valid <= 1'b0;
      integ_chan_ecc_valid <= 1'b0;
      map_chan_read_valid <= 1'b0;
      map_chan_write_valid <= 1'b0;
      alloc_chan_read_valid <= 1'b0;
      alloc_chan_write_valid <= 1'b0;
      integ_chan_write_valid <= 1'b0;
      scrub_chan_job_valid <= 1'b0;
      scrub_chan_write_valid <= 1'b0;
      chan_integ_ready <= 1'b0;
      chan_integ_ecc_ready <= 1'b0;
      chan_map_rsp_ready <= 1'b0;
      chan_alloc_rsp_ready <= 1'b0;
    end else begin
      bit busy;
      cycle++;

      // Writes accepted this cycle go ahead of reads accepted with them
      if (map_chan_write_valid && map_chan_write_ready) accept_write(map_chan_write);
      if (alloc_chan_write_valid && alloc_chan_write_ready) accept_write(alloc_chan_write);
      if (integ_chan_write_valid && integ_chan_write_ready) accept_write(integ_chan_write);
      if (scrub_chan_write_valid && scrub_chan_write_ready) accept_write(scrub_chan_write);
      if (disp_chan_job_valid && disp_chan_job_ready) accept_job(disp_chan_job);
      if (scrub_chan_job_valid && scrub_chan_job_ready) accept_job(scrub_chan_job);
      if (integ_chan_ecc_valid && integ_chan_ecc_ready) accept_ecc(integ_chan_ecc_req);
      if (map_chan_read_valid && map_chan_read_ready) accept_meta(map_chan_read);
      if (alloc_chan_read_valid && alloc_chan_read_ready) accept_meta(alloc_chan_read);

      // Stripe port
      if (stripe_cmd_valid && stripe_cmd_ready) begin
        if (stripe_cmd.op == STRIPE_WRITE) begin
          port_writes++;
          if (port_order.size() == 0) begin
            fail("port write with no queued write");
          end else begin
            if (stripe_cmd.addr != port_order[0].addr ||
                stripe_cmd_wdata !== port_order[0].data) begin
              fail("port write out of order or wrong data");
            end
            if (measure_writes && (cycle - write_cycle[0]) > write_wait_max) begin
              write_wait_max = cycle - write_cycle[0];
            end
            void'(port_order.pop_front());
            void'(write_cycle.pop_front());
            writes_measured++;
          end
        end else begin
          port_reads++;
        end
      end

      // Write completions, in queue order
      if (chan_write_done_valid) begin
        checks++;
        if (write_order.size() == 0) begin
          fail("write done with nothing queued");
        end else begin
          if (chan_write_done.addr != write_order[0].addr ||
              chan_write_done.kind != write_order[0].kind ||
              chan_write_done.last != write_order[0].last) begin
            fail("write done does not match the oldest write");
          end
          void'(write_order.pop_front());
          last_progress = cycle;
        end
      end

      // Job outputs
      if (chan_integ_valid && chan_integ_ready) begin
        int key;
        key = int'(chan_integ_job.tag);
        if (chan_integ_beat.first && job_sent.exists(
                key
            ) && job_sent[key].kind == JOB_HOST_READ) begin
          if (host_order.size() == 0 || host_order[0] != key) fail("host jobs out of order");
          else void'(host_order.pop_front());
        end
        if (job_sent.exists(key) && chan_integ_job != job_sent[key]) fail("job descriptor differs");
        check_beat(key, chan_integ_beat, "integ");
        if (chan_integ_beat.last && job_sent.exists(
                key
            ) && job_sent[key].kind == JOB_HOST_READ &&
                (cycle - accept_cycle[key]) > host_latency_max) begin
          host_latency_max = cycle - accept_cycle[key];
        end
      end
      if (chan_integ_ecc_valid && chan_integ_ecc_ready) begin
        int key;
        key = ECC_KEY + int'(chan_integ_ecc_job.tag);
        if (ecc_sent.exists(key) && chan_integ_ecc_job != ecc_sent[key]) fail("ecc descriptor");
        check_beat(key, chan_integ_ecc_beat, "ecc");
        if (chan_integ_ecc_beat.last) begin
          ecc_jobs_done++;
          if ((cycle - accept_cycle[key] - beats_done[key]) > ecc_latency_max) begin
            ecc_latency_max = cycle - accept_cycle[key] - beats_done[key];
          end
        end
      end
      if (chan_map_rsp_valid && chan_map_rsp_ready) begin
        check_beat(META_KEY + int'(chan_map_rsp.id),
                   '{data: chan_map_rsp.data, first: 1'b1, last: 1'b1}, "map");
      end
      if (chan_alloc_rsp_valid && chan_alloc_rsp_ready) begin
        check_beat(META_KEY + int'(chan_alloc_rsp.id),
                   '{data: chan_alloc_rsp.data, first: 1'b1, last: 1'b1}, "alloc");
      end

      if (dut.any_blocked) blocked_cycles++;

      // Credit use
      if (32'(dut.return_side.host_ring.used_q) > host_used_max)
        host_used_max = 32'(dut.return_side.host_ring.used_q);
      if (32'(dut.return_side.bulk_ring.used_q) > bulk_used_max)
        bulk_used_max = 32'(dut.return_side.bulk_ring.used_q);
      if (32'(dut.return_side.meta_ring.used_q) > meta_used_max)
        meta_used_max = 32'(dut.return_side.meta_ring.used_q);
      if (32'(dut.return_side.err_ring.used_q) > err_used_max)
        err_used_max = 32'(dut.return_side.err_ring.used_q);

      // Next offers; an offer stays until taken
      busy = disp_chan_job_valid && !disp_chan_job_ready;
      if (!busy) begin
        disp_chan_job_valid <= 1'b0;
        if (chance(host_rate) || chance(fill_rate)) begin
          read_job_t job;
          bit host;
          host = host_only || ((host_rate >= fill_rate) ? chance(90) : chance(10));
          job  = make_job(host ? JOB_HOST_READ : JOB_FILL, host ? host_max_stripes : 52);
          if (range_readable(
                  job.first_stripe, int'(job.stripe_count)
              ) && !key_busy(
                  int'(job.tag)
              )) begin
            for (int i = 0; i < int'(job.stripe_count); i++) lock_read(job.first_stripe + i);
            next_tag = (next_tag + 1) % 256;
            disp_chan_job_valid <= 1'b1;
            disp_chan_job <= job;
          end
        end
      end

      busy = scrub_chan_job_valid && !scrub_chan_job_ready;
      if (!busy) begin
        scrub_chan_job_valid <= 1'b0;
        if (chance(scrub_rate)) begin
          read_job_t job;
          job = make_job(JOB_SCRUB_READ, 20);
          if (range_readable(
                  job.first_stripe, int'(job.stripe_count)
              ) && !key_busy(
                  int'(job.tag)
              )) begin
            for (int i = 0; i < int'(job.stripe_count); i++) lock_read(job.first_stripe + i);
            next_tag = (next_tag + 1) % 256;
            scrub_chan_job_valid <= 1'b1;
            scrub_chan_job <= job;
          end
        end
      end

      busy = integ_chan_ecc_valid && !integ_chan_ecc_ready;
      if (!busy) begin
        integ_chan_ecc_valid <= 1'b0;
        if (chance(ecc_rate)) begin
          chan_ecc_req_t req;
          stripe_addr_t  list[$];
          req = make_ecc();
          ecc_stripes(req, list);
          if (range_readable(
                  list[0], int'(list[$] - list[0]) + 1
              ) && !key_busy(
                  ECC_KEY + int'(req.tag)
              )) begin
            foreach (list[i]) lock_read(list[i]);
            next_ecc_tag = (next_ecc_tag + 1) % 256;
            integ_chan_ecc_valid <= 1'b1;
            integ_chan_ecc_req   <= req;
          end
        end
      end

      busy = map_chan_read_valid && !map_chan_read_ready;
      if (!busy) begin
        map_chan_read_valid <= 1'b0;
        if (chance(map_read_rate)) begin
          chan_meta_read_t read;
          read.id   = meta_id_t'(next_meta_id);
          read.addr = $urandom % ADDR_SPACE;
          if (range_readable(read.addr, 1) && !key_busy(META_KEY + int'(read.id))) begin
            lock_read(read.addr);
            next_meta_id = (next_meta_id + 1) % 256;
            map_chan_read_valid <= 1'b1;
            map_chan_read <= read;
          end
        end
      end

      busy = alloc_chan_read_valid && !alloc_chan_read_ready;
      if (!busy) begin
        alloc_chan_read_valid <= 1'b0;
        if (chance(alloc_read_rate)) begin
          chan_meta_read_t read;
          read.id   = meta_id_t'(next_meta_id);
          read.addr = $urandom % ADDR_SPACE;
          if (range_readable(read.addr, 1) && !key_busy(META_KEY + int'(read.id))) begin
            lock_read(read.addr);
            next_meta_id = (next_meta_id + 1) % 256;
            alloc_chan_read_valid <= 1'b1;
            alloc_chan_read <= read;
          end
        end
      end

      if (!(map_chan_write_valid && !map_chan_write_ready)) begin
        stripe_write_t write;
        map_chan_write_valid <= new_write(JOB_MAP_WRITE, write);
        map_chan_write <= write;
      end
      if (!(alloc_chan_write_valid && !alloc_chan_write_ready)) begin
        stripe_write_t write;
        alloc_chan_write_valid <= new_write(JOB_FREELIST_WRITE, write);
        alloc_chan_write <= write;
      end
      if (!(integ_chan_write_valid && !integ_chan_write_ready)) begin
        stripe_write_t write;
        integ_chan_write_valid <= new_write(JOB_EVICT_WRITE, write);
        integ_chan_write <= write;
      end
      if (!(scrub_chan_write_valid && !scrub_chan_write_ready)) begin
        stripe_write_t write;
        scrub_chan_write_valid <= new_write(JOB_SCRUB_WRITE, write);
        scrub_chan_write <= write;
      end

      chan_integ_ready <= !hold_host_output && chance(integ_ready_rate);
      chan_integ_ecc_ready <= chance(ecc_ready_rate);
      chan_map_rsp_ready <= chance(meta_ready_rate);
      chan_alloc_rsp_ready <= chance(meta_ready_rate);

      if (cycle - last_progress > STALL_LIMIT && outstanding() != 0) begin
        fail("no progress with work outstanding");
        last_progress = cycle;
      end
      if (cycle > WATCHDOG_CYCLES) begin
        $display("ERROR watchdog expired at cycle %0d", cycle);
        $display("FAIL rga_chan_tb");
        $finish;
      end
    end
  end

  // Write offers
  function automatic bit new_write(job_kind_e kind, output stripe_write_t write);
    write = make_write(kind);
    if (!chance(write_rate) || !writable(write.addr)) return 1'b0;
    if (!writes_presented.exists(write.addr)) writes_presented[write.addr] = 0;
    writes_presented[write.addr]++;
    return 1'b1;
  endfunction

  task automatic set_rates(int unsigned host, int unsigned fill, int unsigned scrub,
                           int unsigned ecc, int unsigned meta, int unsigned write);
    host_rate = host;
    fill_rate = fill;
    scrub_rate = scrub;
    ecc_rate = ecc;
    map_read_rate = meta;
    alloc_read_rate = meta;
    write_rate = write;
  endtask

  task automatic quiesce(int unsigned limit);
    set_rates(0, 0, 0, 0, 0, 0);
    hold_host_output = 1'b0;
    repeat (limit) begin
      @(posedge clk);
      if (outstanding() == 0 && !disp_chan_job_valid && !integ_chan_ecc_valid &&
          !map_chan_read_valid && !alloc_chan_read_valid && !scrub_chan_job_valid &&
          !map_chan_write_valid && !alloc_chan_write_valid && !integ_chan_write_valid &&
          !scrub_chan_write_valid) begin
        return;
      end
    end
    fail($sformatf("traffic did not drain, %0d items left", outstanding()));
  endtask

  // Saturated host reads, or one job in ten a fill, with no backpressure
  task automatic measure_read_rate(int unsigned latency, bit reads_only);
    longint window_start;
    longint reads_start;
    real rate;
    string traffic;
    traffic = reads_only ? "host reads only" : "one job in ten a fill";
    memory.set_latency(latency);
    host_only = reads_only;
    set_rates(100, 0, 0, 0, 0, 0);
    repeat (500) @(posedge clk);
    reads_start  = port_reads;
    window_start = cycle;
    repeat (6000) @(posedge clk);
    rate = real'(port_reads - reads_start) / real'(cycle - window_start);
    $display("read throughput: %.3f stripes per cycle at the port, L = %0d, %s (target %.3f)",
             rate, latency, traffic, PORT_RATE);
    if (rate < 0.95 * PORT_RATE) fail("read throughput below 95% of the port rate");
    quiesce(20000);
    host_only = 1'b0;
    memory.set_latency(LATENCY);
  endtask

  task automatic apply_reset(int unsigned cycles);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    flush_reference();
    rst_n = 1'b1;
  endtask

  initial begin
    set_rates(0, 0, 0, 0, 0, 0);
    integ_ready_rate = 100;
    ecc_ready_rate = 100;
    meta_ready_rate = 100;
    host_max_stripes = 13;
    hold_host_output = 1'b0;
    host_only = 1'b0;
    measure_writes = 1'b0;
    rst_n = 1'b0;
    for (int addr = 0; addr < ADDR_SPACE; addr++) begin
      memory.backdoor_write(stripe_addr_t'(addr), random_data());
    end
    repeat (3) @(negedge clk);
    flush_reference();
    rst_n = 1'b1;

    // Mixed traffic with backpressure everywhere
    memory.set_ready_percent(70);
    integ_ready_rate = 70;
    ecc_ready_rate   = 60;
    meta_ready_rate  = 60;
    set_rates(30, 8, 4, 3, 10, 12);
    repeat (12000) @(posedge clk);

    // Reset in mid-traffic, with offers waiting in the first cycle after it
    apply_reset(4);
    repeat (8000) @(posedge clk);
    quiesce(20000);
    $display(
        "mixed traffic: %0d beats checked, host job latency max %0d cycles (overloaded, no target)",
        checks, host_latency_max);

    // Read throughput at L, and at L = 120, where a ring must cover a round
    // trip of about 135 cycles
    memory.set_ready_percent(100);
    integ_ready_rate = 100;
    ecc_ready_rate   = 100;
    meta_ready_rate  = 100;
    host_max_stripes = 52;
    memory.set_conflict_penalty(0);
    memory.set_jitter(0);
    measure_read_rate(LATENCY, 1'b0);
    measure_read_rate(LONG_LATENCY, 1'b0);
    measure_read_rate(LONG_LATENCY, 1'b1);
    memory.set_conflict_penalty(6);
    memory.set_jitter(JITTER);

    // Write starvation: saturated host reads plus a steady write stream
    host_max_stripes = 13;
    measure_writes   = 1'b1;
    set_rates(100, 0, 0, 0, 0, 6);
    repeat (10000) @(posedge clk);
    set_rates(100, 0, 0, 0, 0, 1);
    repeat (10000) @(posedge clk);
    measure_writes = 1'b0;
    quiesce(20000);
    $display("write wait: max %0d cycles over %0d writes (bound %0d)", write_wait_max,
             writes_measured, WQ_WAIT_BOUND);
    if (write_wait_max > WQ_WAIT_BOUND) fail("write waited past the documented bound");

    // Error path with the normal output stalled and its credits used up. Long
    // jobs, so that the host ring's jobs cover all of its slots.
    host_max_stripes = 52;
    hold_host_output = 1'b1;
    ecc_latency_max  = 0;
    set_rates(100, 30, 0, 0, 0, 0);
    repeat (400) @(posedge clk);
    set_rates(0, 0, 0, 0, 0, 0);
    repeat (LATENCY * 2) @(posedge clk);
    $display("normal credits in use with the output stalled: host %0d/%0d bulk %0d/%0d",
             dut.return_side.host_ring.used_q, HOST_SLOTS, dut.return_side.bulk_ring.used_q,
             BULK_SLOTS);
    if (dut.return_side.host_ring.used_q != HOST_SLOTS) begin
      fail("host ring not full for the error-path case");
    end
    begin
      longint done_start;
      done_start = ecc_jobs_done;
      set_rates(0, 0, 0, 1, 0, 0);
      repeat (3000) @(posedge clk);
      set_rates(0, 0, 0, 0, 0, 0);
      repeat (ERR_PATH_BOUND + 100) @(posedge clk);
      $display(
          "error path with normal credits exhausted: %0d fetches, max %0d cycles beyond one per stripe (bound %0d)",
          ecc_jobs_done - done_start, ecc_latency_max, ERR_PATH_BOUND);
      if (ecc_jobs_done == done_start) fail("no error-path fetch completed");
      if (ecc_latency_max > ERR_PATH_BOUND) fail("error-path fetch too slow");
    end
    hold_host_output = 1'b0;
    quiesce(20000);

    $display("credits used: host %0d/%0d bulk %0d/%0d meta %0d/%0d err %0d/%0d", host_used_max,
             HOST_SLOTS, bulk_used_max, BULK_SLOTS, meta_used_max, META_SLOTS, err_used_max,
             ERR_SLOTS);
    $display("port: %0d reads, %0d writes, %0d out-of-order returns", port_reads, port_writes,
             memory.out_of_order_total);
    if (memory.out_of_order_total == 0) fail("memory returned nothing out of order");
    $display("reads held behind a queued write to their stripe: %0d cycles", blocked_cycles);
    if (blocked_cycles == 0) fail("no read ever met a queued write to its stripe");
    if (errors == 0) begin
      $display("PASS rga_chan_tb: %0d checks", checks);
    end else begin
      $display("FAIL rga_chan_tb: %0d errors, %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
