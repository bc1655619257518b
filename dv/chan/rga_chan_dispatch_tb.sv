// Job dispatcher unit test
module rga_chan_dispatch_tb;
  import rga_pkg::*;
  import rga_chan_pkg::*;

  localparam rga_cfg_t CFG = CFG_SMALL;
  localparam int unsigned SUBS = CFG.subchannels;
  localparam int unsigned LZ4_SLOTS = CFG.lz4_decoders;
  localparam int unsigned DEFLATE_SLOTS = CFG.deflate_decoders * CFG.deflate_lanes;
  localparam int unsigned LATENCY = 40;
  // A read is in its pool's order two cycles after its handshake here
  localparam int unsigned SETTLE = 3;
  localparam longint WATCHDOG_CYCLES = 200000;
  localparam int unsigned STALL_LIMIT = 5000;
  localparam int unsigned PARK_STRIPES = 208;
  localparam int unsigned PARK_JOBS = 4;
  // Stripes the port returns in L cycles, rounded down to 7 in 8, and 48
  localparam int BACKLOG_LIMIT = DISPATCH_BACKLOG_STRIPES + LATENCY - LATENCY / 8;

  logic clk;
  logic rst_n;
  deadline_t disp_host_time;
  logic map_disp_valid;
  logic map_disp_ready;
  disp_req_t map_disp_req;
  logic [LZ4_SLOTS-1:0] lzd_disp_done;
  logic [DEFLATE_SLOTS-1:0] infl_disp_done;
  logic disp_xbar_lz4_valid;
  disp_assign_t disp_xbar_lz4;
  logic disp_xbar_deflate_valid;
  disp_assign_t disp_xbar_deflate;
  logic [SUBS-1:0] disp_chan_job_valid;
  logic [SUBS-1:0] disp_chan_job_ready;
  read_job_t [SUBS-1:0] disp_chan_job;
  logic [SUBS-1:0] chan_disp_park_release;
  stripe_count_t [SUBS-1:0] chan_disp_park_stripes;
  logic [SUBS-1:0] chan_disp_stripe_valid;
  disp_stripe_t [SUBS-1:0] chan_disp_stripe;

  rga_chan_dispatch #(
      .CFG(CFG),
      .LZ4_QUEUED(1'b1),
      .PARK_STRIPES(PARK_STRIPES),
      .PARK_JOBS(PARK_JOBS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .disp_host_time(disp_host_time),
      .csr_disp_latency(latency_t'(LATENCY)),
      .map_disp_valid(map_disp_valid),
      .map_disp_ready(map_disp_ready),
      .map_disp_req(map_disp_req),
      .lzd_disp_done(lzd_disp_done),
      .infl_disp_done(infl_disp_done),
      .disp_xbar_lz4_valid(disp_xbar_lz4_valid),
      .disp_xbar_lz4(disp_xbar_lz4),
      .disp_xbar_deflate_valid(disp_xbar_deflate_valid),
      .disp_xbar_deflate(disp_xbar_deflate),
      .disp_chan_job_valid(disp_chan_job_valid),
      .disp_chan_job_ready(disp_chan_job_ready),
      .disp_chan_job(disp_chan_job),
      .chan_disp_park_release(chan_disp_park_release),
      .chan_disp_park_stripes(chan_disp_park_stripes),
      .chan_disp_stripe_valid(chan_disp_stripe_valid),
      .chan_disp_stripe(chan_disp_stripe)
  );

  typedef struct {
    int tag;
    int pool;
    bit fill;
    int sub;
    deadline_t deadline;
    longint accepted;
    bit assigned;
    int decoder;
    int stripes;
  } job_t;

  // Park room of a queued read, given back some time after its decoder
  // opens it
  typedef struct {
    longint due;
    int stripes;
  } park_release_t;

  // A decoder job at its subchannel, whose stripes leave the scheduler one
  // a cycle at random, starting L cycles after it arrived
  typedef struct {
    int tag;
    int pool;
    int decoder;
    int stripes;
    longint start;
  } sub_job_t;

  job_t jobs[int];
  sub_job_t sub_jobs[SUBS][$];
  // Reference backlog per pool and subchannel, as the pools see it
  int backlog[2][SUBS];
  // A decoder ends its job only once the job's stripes have all come
  int lz4_open_tag[LZ4_SLOTS];
  int lz4_queued_tag[LZ4_SLOTS];
  bit stripes_done[int];
  int unsigned backlog_max[2];
  int unsigned backlog_held;
  longint lz4_done_at[LZ4_SLOTS];
  longint deflate_done_at[DEFLATE_SLOTS];
  bit lz4_busy[LZ4_SLOTS];
  // A busy LZ4 decoder running a read can hold one more read, which starts
  // once the first is done
  bit lz4_fill[LZ4_SLOTS];
  bit lz4_queued[LZ4_SLOTS];
  int lz4_queued_sub[LZ4_SLOTS];
  int lz4_queued_stripes[LZ4_SLOTS];
  int park_room[SUBS];
  int park_jobs[SUBS];
  park_release_t park_releases[SUBS][$];
  longint lz4_free_since[LZ4_SLOTS];
  int unsigned subs_queued_twice;
  int unsigned queued_reads;
  bit deflate_busy[DEFLATE_SLOTS];
  int delivered[int];

  longint cycle;
  longint last_progress;
  int unsigned errors;
  int unsigned checks;
  int unsigned next_tag;
  int unsigned read_rate;
  int unsigned fill_rate;
  int unsigned ready_rate;
  int unsigned decode_min;
  int unsigned decode_span;
  int unsigned lz4_only;
  int unsigned burst_fills;
  int unsigned order_checks;
  int unsigned fills_assigned;
  int unsigned fill_share_max;
  longint fill_wait_max;
  int reads_while_starving[int];
  longint last_assign[2];
  int unsigned back_to_back[2];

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

  // Reference deadline: acceptance plus four idle bounds of the mode
  function automatic deadline_t reference_deadline(rga_mode_e mode, deadline_t accepted);
    int bound;
    case (mode)
      MODE_LZ4_4K: bound = LATENCY + 168;
      MODE_DEFL_1K: bound = LATENCY + 720;
      MODE_DEFL_4K: bound = LATENCY + 2256;
      default: bound = LATENCY + 72;
    endcase
    return deadline_t'(int'(accepted) + 4 * bound);
  endfunction

  function automatic bit earlier(deadline_t a, deadline_t b);
    return $signed(16'(a - b)) < 0;
  endfunction

  function automatic int pool_of(rga_mode_e mode);
    if (mode == MODE_LZ4_1K || mode == MODE_LZ4_4K) return 0;
    if (mode == MODE_DEFL_1K || mode == MODE_DEFL_4K) return 1;
    return 2;
  endfunction

  // A tag goes out again only once no decoder and no subchannel holds a job
  // under it, since decoder ends and stripe reports are matched by tag
  function automatic bit tag_in_use(int tag);
    for (int d = 0; d < LZ4_SLOTS; d++) begin
      if (lz4_busy[d] && (lz4_open_tag[d] == tag || (lz4_queued[d] && lz4_queued_tag[d] == tag))) begin
        return 1'b1;
      end
    end
    for (int sub = 0; sub < SUBS; sub++) begin
      foreach (sub_jobs[sub][index]) if (sub_jobs[sub][index].tag == tag) return 1'b1;
    end
    return jobs.exists(tag);
  endfunction

  // Reads the pools hold; kept under the slot count so that every read
  // the testbench counts as waiting is inside a pool
  function automatic int waiting_reads();
    int count;
    count = 0;
    foreach (jobs[key]) if (!jobs[key].fill && !jobs[key].assigned) count++;
    return count;
  endfunction

  // Checks at an assignment
  function automatic void check_assign(int pool, disp_assign_t assignment);
    job_t job;
    int   key;
    key = int'(assignment.tag);
    checks++;
    if (!jobs.exists(key) || jobs[key].assigned) begin
      fail($sformatf("assignment of unknown or assigned job %0d", key));
      return;
    end
    job = jobs[key];
    if (job.pool != pool) fail("job assigned in the wrong pool");
    // Reads taken from the slots, not straight from the input stage
    if (!job.fill && cycle - job.accepted >= SETTLE) begin
      if (cycle - last_assign[pool] == 1) back_to_back[pool]++;
      last_assign[pool] = cycle;
    end
    if (int'(assignment.sub) != job.sub) fail("assignment names the wrong subchannel");
    // A job goes only to a subchannel with a short backlog of its pool
    if (backlog[pool][job.sub] >= BACKLOG_LIMIT) begin
      fail($sformatf("job %0d assigned with a backlog of %0d stripes", key, backlog[pool][job.sub]
           ));
    end
    if (backlog[pool][job.sub] > int'(backlog_max[pool]))
      backlog_max[pool] = backlog[pool][job.sub];
    if (pool == 0) begin
      if (lz4_busy[assignment.decoder] && job.fill) fail("fill queued on a busy LZ4 decoder");
      if (lz4_busy[assignment.decoder] && lz4_fill[assignment.decoder]) begin
        fail("read queued behind a fill");
      end
      if (lz4_queued[assignment.decoder]) fail("third job on an LZ4 decoder");
      // A queued read must find room for all of its stripes and a job entry
      // in its subchannel's park buffer
      if (lz4_busy[assignment.decoder]) begin
        if (park_room[job.sub] < job.stripes || park_jobs[job.sub] == 0) begin
          fail("read queued without room in its park buffer");
        end
        for (int d = 0; d < LZ4_SLOTS; d++) begin
          if (lz4_queued[d] && lz4_queued_sub[d] == job.sub) subs_queued_twice++;
        end
        park_room[job.sub] -= job.stripes;
        park_jobs[job.sub]--;
      end
      if (lz4_busy[assignment.decoder]) begin
        lz4_queued[assignment.decoder] = 1'b1;
        lz4_queued_sub[assignment.decoder] = job.sub;
        lz4_queued_stripes[assignment.decoder] = job.stripes;
        queued_reads++;
      end else begin
        lz4_busy[assignment.decoder] = 1'b1;
        lz4_fill[assignment.decoder] = job.fill;
        lz4_done_at[assignment.decoder] = cycle + decode_min + $urandom % (decode_span + 1);
      end
    end else begin
      if (deflate_busy[assignment.decoder]) fail("busy Deflate decoder assigned");
      deflate_busy[assignment.decoder] = 1'b1;
      deflate_done_at[assignment.decoder] = cycle + decode_min + $urandom % (decode_span + 1);
    end
    // Earliest deadline among the reads settled in the pool that could take
    // a decoder. While one decoder has been free for a few cycles, a read of
    // the same subchannel could take it as well.
    if (!job.fill) begin
      bit settled_free;
      settled_free = pool == 1;
      for (int d = 0; d < LZ4_SLOTS; d++) begin
        if (!lz4_busy[d] && cycle - lz4_free_since[d] > SETTLE + 1) settled_free = 1'b1;
      end
      foreach (jobs[other]) begin
        if (settled_free && jobs[other].pool == pool &&
            !jobs[other].fill && !jobs[other].assigned && other != key &&
            cycle - jobs[other].accepted > SETTLE && jobs[other].sub == job.sub && earlier(
                jobs[other].deadline, job.deadline
            )) begin
          fail($sformatf("job %0d assigned ahead of earlier deadline %0d", key, other));
          break;
        end
      end
      order_checks++;
      foreach (reads_while_starving[fill]) begin
        if (jobs.exists(fill) && jobs[fill].pool == pool) reads_while_starving[fill]++;
      end
    end else begin
      fills_assigned++;
      if (cycle - job.accepted > fill_wait_max) fill_wait_max = cycle - job.accepted;
      if (reads_while_starving.exists(key)) begin
        if (reads_while_starving[key] > fill_share_max) fill_share_max = reads_while_starving[key];
        reads_while_starving.delete(key);
      end
      // The share counts from the last fill the pool served
      foreach (reads_while_starving[fill]) begin
        if (jobs.exists(fill) && jobs[fill].pool == pool) reads_while_starving[fill] = 0;
      end
      foreach (jobs[other]) begin
        if (jobs[other].pool == pool && !jobs[other].fill && !jobs[other].assigned &&
            cycle - jobs[other].accepted > SETTLE && cycle - job.accepted < FILL_STARVE_CYCLES) begin
          fail($sformatf("fill %0d assigned while read %0d waits", key, other));
          break;
        end
      end
    end
    jobs[key].assigned = 1'b1;
    jobs[key].decoder  = int'(assignment.decoder);
    backlog[pool][job.sub] += job.stripes;
    if (pool == 0) begin
      stripes_done.delete(key);
      if (lz4_queued[assignment.decoder]) lz4_queued_tag[assignment.decoder] = key;
      else lz4_open_tag[assignment.decoder] = key;
    end
    last_progress = cycle;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_disp_valid <= 1'b0;
      disp_chan_job_ready <= '0;
      chan_disp_park_release <= '0;
      chan_disp_park_stripes <= '0;
      chan_disp_stripe_valid <= '0;
      chan_disp_stripe <= '0;
      lzd_disp_done <= '0;
      infl_disp_done <= '0;
    end else begin
      cycle++;

      if (map_disp_valid && map_disp_ready) begin
        job_t job;
        job.tag = int'(map_disp_req.job.tag);
        job.pool = pool_of(map_disp_req.mode);
        job.fill = map_disp_req.job.kind == JOB_FILL;
        job.sub = int'(map_disp_req.sub);
        job.deadline = reference_deadline(map_disp_req.mode, map_disp_req.accept_time);
        job.accepted = cycle;
        job.assigned = job.pool == 2;
        job.decoder = -1;
        job.stripes = int'(map_disp_req.job.stripe_count);
        jobs[job.tag] = job;
      end
      if (disp_xbar_lz4_valid) check_assign(0, disp_xbar_lz4);
      if (disp_xbar_deflate_valid) check_assign(1, disp_xbar_deflate);

      // Stripes the pools take at this edge
      for (int sub = 0; sub < SUBS; sub++) begin
        if (chan_disp_stripe_valid[sub]) begin
          int pool;
          pool = chan_disp_stripe[sub].deflate ? 1 : 0;
          backlog[pool][sub]--;
          if (backlog[pool][sub] < 0) fail("stripe of a job that was never assigned");
        end
      end

      // A read held back by its subchannel's backlog while a decoder is free
      for (int sub = 0; sub < SUBS; sub++) begin
        if (backlog[0][sub] >= BACKLOG_LIMIT) begin
          foreach (jobs[key]) begin
            if (jobs[key].pool == 0 && !jobs[key].assigned && jobs[key].sub == sub) begin
              backlog_held++;
              break;
            end
          end
        end
      end

      // Fills become starving after their wait
      foreach (jobs[key]) begin
        if (jobs[key].fill && !jobs[key].assigned && jobs[key].pool != 2 &&
            cycle - jobs[key].accepted == FILL_STARVE_CYCLES + SETTLE) begin
          reads_while_starving[key] = 0;
        end
      end

      // Jobs reaching the subchannels
      for (int sub = 0; sub < SUBS; sub++) begin
        if (disp_chan_job_valid[sub] && disp_chan_job_ready[sub]) begin
          int key;
          key = int'(disp_chan_job[sub].tag);
          checks++;
          if (!jobs.exists(key)) begin
            fail("unknown job at a subchannel");
          end else begin
            if (jobs[key].sub != sub) fail("job sent to the wrong subchannel");
            if (!jobs[key].assigned) fail("job sent before its decoder assignment");
            if (jobs[key].pool != 2 && int'(disp_chan_job[sub].decoder) != jobs[key].decoder) begin
              fail("job carries another decoder");
            end
            if (jobs[key].pool != 2 && disp_chan_job[sub].decoder_deflate != (jobs[key].pool == 1)) begin
              fail("job carries the wrong pool");
            end
            if (!jobs[key].fill && disp_chan_job[sub].deadline != jobs[key].deadline) begin
              fail("job deadline differs from the reference");
            end
            if (jobs[key].pool != 2) begin
              sub_job_t entry;
              entry.tag = key;
              entry.pool = jobs[key].pool;
              entry.decoder = jobs[key].decoder;
              entry.stripes = jobs[key].stripes;
              entry.start = cycle + LATENCY;
              sub_jobs[sub].push_back(entry);
            end
            jobs.delete(key);
            last_progress = cycle;
          end
        end
        disp_chan_job_ready[sub] <= chance(ready_rate);
        chan_disp_stripe_valid[sub] <= 1'b0;
        if (sub_jobs[sub].size() != 0 && sub_jobs[sub][0].start <= cycle && chance(85)) begin
          chan_disp_stripe_valid[sub]   <= 1'b1;
          chan_disp_stripe[sub].deflate <= sub_jobs[sub][0].pool == 1;
          sub_jobs[sub][0].stripes--;
          if (sub_jobs[sub][0].stripes == 0) begin
            stripes_done[sub_jobs[sub][0].tag] = 1'b1;
            void'(sub_jobs[sub].pop_front());
          end
        end
        chan_disp_park_release[sub] <= 1'b0;
        if (park_releases[sub].size() != 0 && park_releases[sub][0].due <= cycle) begin
          park_release_t release_entry;
          release_entry = park_releases[sub].pop_front();
          chan_disp_park_release[sub] <= 1'b1;
          chan_disp_park_stripes[sub] <= stripe_count_t'(release_entry.stripes);
          park_room[sub] += release_entry.stripes;
          park_jobs[sub]++;
        end
      end

      // Decoders finish
      for (int d = 0; d < LZ4_SLOTS; d++) begin
        lzd_disp_done[d] <= 1'b0;
        if (lz4_busy[d] && lz4_done_at[d] <= cycle && stripes_done.exists(lz4_open_tag[d])) begin
          lzd_disp_done[d] <= 1'b1;
          stripes_done.delete(lz4_open_tag[d]);
          if (lz4_queued[d]) begin
            park_release_t release_entry;
            lz4_open_tag[d] = lz4_queued_tag[d];
            release_entry.due = cycle + 1 + $urandom % 40;
            release_entry.stripes = lz4_queued_stripes[d];
            park_releases[lz4_queued_sub[d]].push_back(release_entry);
            lz4_queued[d] = 1'b0;
            lz4_fill[d] = 1'b0;
            lz4_done_at[d] = cycle + 1 + decode_min + $urandom % (decode_span + 1);
          end else begin
            lz4_busy[d] = 1'b0;
            lz4_fill[d] = 1'b0;
            lz4_free_since[d] = cycle;
          end
        end
      end
      for (int d = 0; d < DEFLATE_SLOTS; d++) begin
        infl_disp_done[d] <= deflate_busy[d] && deflate_done_at[d] <= cycle;
        if (deflate_busy[d] && deflate_done_at[d] <= cycle) deflate_busy[d] = 1'b0;
      end

      // New jobs
      if (!(map_disp_valid && !map_disp_ready)) begin
        map_disp_valid <= 1'b0;
        if ((chance(
                read_rate
            ) || chance(
                fill_rate
            )) && jobs.size() < 200 && waiting_reads() < WAIT_SLOTS - 2 && !tag_in_use(
                int'(next_tag)
            )) begin
          disp_req_t req;
          bit fill;
          req  = '0;
          fill = (burst_fills != 0) || chance(fill_rate * 100 / (read_rate + fill_rate + 1));
          if (burst_fills != 0) burst_fills--;
          req.job.kind = fill ? JOB_FILL : JOB_HOST_READ;
          req.job.tag = read_tag_t'(next_tag);
          req.job.first_stripe = $urandom;
          req.job.stripe_count = 7'(1 + $urandom % 52);
          req.sub = sub_t'($urandom % SUBS);
          case (lz4_only ? $urandom % 2 : $urandom % 5)
            0: req.mode = MODE_LZ4_1K;
            1: req.mode = MODE_LZ4_4K;
            2: req.mode = MODE_DEFL_1K;
            3: req.mode = MODE_DEFL_4K;
            default: req.mode = MODE_RAW;
          endcase
          req.accept_time = disp_host_time - deadline_t'($urandom % 30);
          next_tag = (next_tag + 1) % 256;
          map_disp_valid <= 1'b1;
          map_disp_req   <= req;
        end
      end

      if (cycle - last_progress > STALL_LIMIT && jobs.size() != 0) begin
        fail($sformatf("no progress with %0d jobs waiting", jobs.size()));
        last_progress = cycle;
      end
      if (cycle > WATCHDOG_CYCLES) begin
        $display("ERROR watchdog expired at cycle %0d", cycle);
        $display("FAIL rga_chan_dispatch_tb");
        $finish;
      end
    end
  end

  task automatic reset_all();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    jobs.delete();
    reads_while_starving.delete();
    for (int d = 0; d < LZ4_SLOTS; d++) begin
      lz4_busy[d]   = 1'b0;
      lz4_fill[d]   = 1'b0;
      lz4_queued[d] = 1'b0;
    end
    for (int sub = 0; sub < SUBS; sub++) begin
      park_room[sub] = PARK_STRIPES;
      park_jobs[sub] = PARK_JOBS;
      park_releases[sub].delete();
      sub_jobs[sub].delete();
      backlog[0][sub] = 0;
      backlog[1][sub] = 0;
    end
    stripes_done.delete();
    for (int d = 0; d < LZ4_SLOTS; d++) lz4_free_since[d] = 0;
    for (int d = 0; d < DEFLATE_SLOTS; d++) deflate_busy[d] = 1'b0;
    rst_n = 1'b1;
  endtask

  task automatic drain();
    read_rate  = 0;
    fill_rate  = 0;
    ready_rate = 100;
    repeat (20000) begin
      @(posedge clk);
      if (jobs.size() == 0 && !map_disp_valid) return;
    end
    fail($sformatf("%0d jobs never left", jobs.size()));
  endtask

  initial begin
    read_rate = 0;
    fill_rate = 0;
    burst_fills = 0;
    ready_rate = 70;
    decode_min = 20;
    decode_span = 200;
    lz4_only = 0;
    reset_all();

    // Mixed traffic, reset in the middle, offers in the first cycle after it
    read_rate = 12;
    fill_rate = 3;
    repeat (15000) @(posedge clk);
    reset_all();
    repeat (15000) @(posedge clk);
    drain();
    $display("mixed traffic: %0d deadline-order checks, %0d fills assigned, %0d reads queued",
             order_checks, fills_assigned, queued_reads);
    $display("reads from the slots in consecutive cycles: %0d LZ4, %0d Deflate", back_to_back[0],
             back_to_back[1]);
    $display("mixed traffic: %0d reads queued while another read of their subchannel was queued",
             subs_queued_twice);
    $display(
        "mixed traffic: backlog at assignment at most %0d (LZ4) and %0d (Deflate) stripes, limit %0d",
        backlog_max[0], backlog_max[1], BACKLOG_LIMIT);
    $display("mixed traffic: %0d cycles with an LZ4 read held by its subchannel's backlog",
             backlog_held);
    if (queued_reads == 0) fail("no read was queued behind a busy decoder");
    if (backlog_held == 0) fail("no read was held back by its subchannel's backlog");
    if (subs_queued_twice == 0) fail("no subchannel held two queued reads");
    if (back_to_back[0] == 0 || back_to_back[1] == 0) begin
      fail("no pool assigned in two consecutive cycles");
    end

    // Fill share: LZ4 reads that never let the pool empty, then three fills.
    // The reads go first because a read that finds the pool empty is
    // assigned at once and would leave the fills a free decoder.
    lz4_only = 1;
    decode_min = 40;
    decode_span = 20;
    read_rate = 100;
    fill_rate = 0;
    fill_wait_max = 0;
    fill_share_max = 0;
    repeat (200) @(posedge clk);
    burst_fills = 3;
    repeat (30000) @(posedge clk);
    drain();
    $display(
        "fill share under read pressure: fill wait max %0d cycles, at most %0d reads ahead of a starving fill (limit %0d)",
        fill_wait_max, fill_share_max, FILL_SHARE - 1);
    if (fill_share_max > FILL_SHARE - 1) fail("fill share not honoured");
    if (fill_wait_max < FILL_STARVE_CYCLES) fail("no fill reached starvation, share not exercised");

    if (errors == 0) $display("PASS rga_chan_dispatch_tb: %0d checks", checks);
    else $display("FAIL rga_chan_dispatch_tb: %0d errors, %0d checks", errors, checks);
    $finish;
  end

endmodule
