// Hazard-table testbench: random page operations against behavioural page
// buffer, map and allocator stand-ins, with an ordering scoreboard
module tb_hazard;

  import rga_pkg::*;
  import rga_host_pkg::*;
  import rga_host_hazard_pkg::*;

  localparam int unsigned SLOTS = 8;
  localparam int unsigned TAGS = 48;
  localparam int unsigned MAX_PAGES = 32;
  localparam int unsigned WAIT_BOUND = 4000;
  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned RELEASE_BOUND = 400;
  // Held-page phase: pages 0 to 7 are held in turn, pages 8 to 10 are free
  localparam int unsigned HELD_PAGES = 8;
  localparam int unsigned FREE_PAGES = 3;
  localparam int unsigned PORT_READ_BOUND = 64;
  // Directed cases: the page, and the cycles from a step at stage A until
  // an eviction offered behind it must be placed
  localparam page_t DIRECTED_PAGE = page_t'(2);
  localparam int unsigned STEP_EVICT_BOUND = 4;
  localparam string STAGE_NAMES[3] = '{"A", "B", "C"};
  localparam string ENGINE_NAMES[3] = '{"commit", "zero-range step", "poison request"};
  localparam string REQUEST_NAMES[8] = '{
      "read",
      "write",
      "withdraw",
      "fill done",
      "commit",
      "zero",
      "poison",
      "scrub"
  };

  typedef enum int {
    READER_IDLE,
    READER_ACCEPTED,
    READER_PLACED,
    READER_AT_A,
    READER_PARKED,
    READER_REGISTERED,
    READER_TRANSFERRED
  } reader_state_e;

  typedef enum int {
    EVICT_NONE,
    EVICT_RUNNING,
    EVICT_COMMIT_WAIT
  } evict_state_e;

  logic clk;
  logic rst_n;

  // Stimulus toward the design
  logic host_haz_read_valid;
  logic haz_host_read_ready;
  host_read_req_t host_haz_read;
  logic host_haz_write_valid;
  logic haz_host_write_ready;
  host_write_req_t host_haz_write;
  logic pbuf_haz_victim_valid;
  logic haz_pbuf_victim_ready;
  haz_victim_t pbuf_haz_victim;
  logic pbuf_haz_withdraw_valid;
  logic haz_pbuf_withdraw_ready;
  haz_frame_op_t pbuf_haz_withdraw;
  logic pbuf_haz_fill_done_valid;
  logic haz_pbuf_fill_done_ready;
  haz_frame_op_t pbuf_haz_fill_done;
  logic commit_haz_valid;
  logic haz_commit_ready;
  evict_commit_t commit_haz;
  logic csr_haz_zero_valid;
  logic haz_csr_zero_ready;
  page_t csr_haz_zero_page;
  logic haz_csr_zero_done;
  logic integ_haz_poison_valid;
  logic haz_integ_poison_ready;
  haz_poison_req_t integ_haz_poison;
  logic chan_haz_scrub_valid;
  logic haz_chan_scrub_ready;
  page_t chan_haz_scrub_page;
  logic pbuf_haz_read_ready;
  logic map_haz_read_ready;
  logic pbuf_haz_op_ready;
  logic map_haz_op_ready;
  logic pbuf_haz_frame_ready;
  logic haz_pipe_read_valid_a;
  haz_read_t haz_pipe_read_a;
  logic haz_pipe_op_valid_a;
  haz_op_t haz_pipe_op_a;
  logic map_haz_resolve_valid_b;
  haz_resolve_t map_haz_resolve_b;
  logic map_haz_resolve_valid;
  logic haz_map_resolve_ready;
  haz_resolve_t map_haz_resolve;
  logic map_haz_poison_done;
  logic read_haz_leave_valid;
  reader_t read_haz_leave;
  logic reader_alloc_enter;
  epoch_t alloc_reader_epoch;
  logic reader_alloc_leave;
  epoch_t reader_alloc_leave_epoch;
  logic haz_top_busy;

  rga_host_hazard #(
      .SLOTS(SLOTS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .host_haz_read_valid(host_haz_read_valid),
      .haz_host_read_ready(haz_host_read_ready),
      .host_haz_read(host_haz_read),
      .host_haz_write_valid(host_haz_write_valid),
      .haz_host_write_ready(haz_host_write_ready),
      .host_haz_write(host_haz_write),
      .pbuf_haz_victim_valid(pbuf_haz_victim_valid),
      .haz_pbuf_victim_ready(haz_pbuf_victim_ready),
      .pbuf_haz_victim(pbuf_haz_victim),
      .pbuf_haz_withdraw_valid(pbuf_haz_withdraw_valid),
      .haz_pbuf_withdraw_ready(haz_pbuf_withdraw_ready),
      .pbuf_haz_withdraw(pbuf_haz_withdraw),
      .pbuf_haz_fill_done_valid(pbuf_haz_fill_done_valid),
      .haz_pbuf_fill_done_ready(haz_pbuf_fill_done_ready),
      .pbuf_haz_fill_done(pbuf_haz_fill_done),
      .commit_haz_valid(commit_haz_valid),
      .haz_commit_ready(haz_commit_ready),
      .commit_haz(commit_haz),
      .csr_haz_zero_valid(csr_haz_zero_valid),
      .haz_csr_zero_ready(haz_csr_zero_ready),
      .csr_haz_zero_page(csr_haz_zero_page),
      .haz_csr_zero_done(haz_csr_zero_done),
      .integ_haz_poison_valid(integ_haz_poison_valid),
      .haz_integ_poison_ready(haz_integ_poison_ready),
      .integ_haz_poison(integ_haz_poison),
      .chan_haz_scrub_valid(chan_haz_scrub_valid),
      .haz_chan_scrub_ready(haz_chan_scrub_ready),
      .chan_haz_scrub_page(chan_haz_scrub_page),
      .pbuf_haz_read_ready(pbuf_haz_read_ready),
      .map_haz_read_ready(map_haz_read_ready),
      .pbuf_haz_op_ready(pbuf_haz_op_ready),
      .map_haz_op_ready(map_haz_op_ready),
      .pbuf_haz_frame_ready(pbuf_haz_frame_ready),
      .haz_pipe_read_valid_a(haz_pipe_read_valid_a),
      .haz_pipe_read_a(haz_pipe_read_a),
      .haz_pipe_op_valid_a(haz_pipe_op_valid_a),
      .haz_pipe_op_a(haz_pipe_op_a),
      .map_haz_resolve_valid_b(map_haz_resolve_valid_b),
      .map_haz_resolve_b(map_haz_resolve_b),
      .map_haz_resolve_valid(map_haz_resolve_valid),
      .haz_map_resolve_ready(haz_map_resolve_ready),
      .map_haz_resolve(map_haz_resolve),
      .map_haz_poison_done(map_haz_poison_done),
      .map_haz_poison_convert(1'b0),
      .read_haz_leave_valid(read_haz_leave_valid),
      .read_haz_leave(read_haz_leave),
      .reader_alloc_enter(reader_alloc_enter),
      .alloc_reader_epoch(alloc_reader_epoch),
      .reader_alloc_leave(reader_alloc_leave),
      .reader_alloc_leave_epoch(reader_alloc_leave_epoch),
      .haz_top_busy(haz_top_busy)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Phase knobs
  int unsigned pages;
  int unsigned read_percent;
  int unsigned hot_page_percent;
  int unsigned write_percent;
  int unsigned evict_percent;
  int unsigned zero_percent;
  int unsigned poison_percent;
  int unsigned scrub_percent;
  int unsigned park_percent;
  int unsigned park_min;
  int unsigned park_max;
  int unsigned credit_percent;
  int unsigned frame_percent;
  bit traffic;
  bit held_phase;
  page_t held_target;
  bit directed;

  // Scoreboard state
  longint unsigned now;
  longint unsigned seq;
  int unsigned errors;
  reader_state_e reader_state[READERS];
  page_t reader_page[READERS];
  longint unsigned reader_seq[READERS];
  longint unsigned reader_resolved[READERS];
  longint unsigned reader_due[READERS];
  bit reader_stored[READERS];
  epoch_t reader_epoch[READERS];
  bit reader_leave_ignored[READERS];
  evict_state_e evict_state[MAX_PAGES];
  frame_t evict_frame[MAX_PAGES];
  longint unsigned evict_due[MAX_PAGES];
  bit evict_filled[MAX_PAGES];
  bit zero_pending[MAX_PAGES];
  longint unsigned zero_seq[MAX_PAGES];
  bit poison_pending[MAX_PAGES];
  longint unsigned poison_seq[MAX_PAGES];
  longint unsigned commit_seq[MAX_PAGES];
  bit poison_engine_busy;
  bit poison_held;
  epoch_t poison_held_epoch;
  bit poison_released;
  longint unsigned poison_done_at;
  longint unsigned poison_issue_cycle;
  longint unsigned engine_placed_at[3];
  bit engine_waiting[3];
  longint unsigned enters;
  longint unsigned leaves;
  longint unsigned held_leaves;

  // A read is placed when it reaches stage A, which may be after its
  // handshake when the table held it aside. Page order gives a read placed
  // in a cycle the place reserved before that cycle's ops.
  longint unsigned lane_seq;
  longint unsigned reader_accepted_at[READERS];
  haz_read_t reader_accepted[READERS];
  bit write_check_q;
  page_t write_check_page_q;
  longint unsigned write_check_at_q;

  // Driver state
  bit expect_op_a_q;
  haz_op_t expected_op_a_q;
  int unsigned waits[8];
  int unsigned evict_hold;
  longint unsigned zero_next;
  page_t withdraw_queue[$];
  page_t fill_queue[$];
  page_t commit_queue[$];

  // Measured figures
  longint unsigned read_offered;
  longint unsigned read_placed;
  longint unsigned write_offered;
  longint unsigned write_placed;
  longint unsigned max_engine_wait;
  longint unsigned max_request_wait;
  longint unsigned commits_done;
  longint unsigned zeros_done;
  longint unsigned poisons_done;
  longint unsigned parked_reads;
  longint unsigned held_aside;
  longint unsigned passed_held;
  longint unsigned max_aside_wait;
  longint unsigned scrubs_done;
  longint unsigned withdraws_done;
  longint unsigned drops_done;
  int unsigned held_now;
  int unsigned max_held_now;
  int unsigned port_read_wait;
  int unsigned max_port_read_wait;
  longint unsigned free_reads_past;
  longint unsigned held_pages_done;

  // Reads and ops at stage A, for drops
  bit recent_valid[3];
  page_t recent_page[3];

  // Zero-range steps and poison requests at stage A in this cycle and the
  // two before, for eviction starts
  bit frame_recent_valid[3];
  page_t frame_recent_page[3];

  // Directed cases
  longint unsigned directed_step_a;
  longint unsigned directed_victim_at;
  bit directed_offer_seen;

  function automatic int unsigned chance(int unsigned percent);
    return (($urandom % 100) < percent) ? 1 : 0;
  endfunction

  function automatic page_t free_page();
    return page_t'(HELD_PAGES + ($urandom % FREE_PAGES));
  endfunction

  function automatic page_t pick_page();
    if (held_phase) begin
      return held_target;
    end
    if (chance(hot_page_percent) != 0) begin
      return '0;
    end
    return page_t'($urandom % pages);
  endfunction

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", now, message);
    end
  endtask

  // Every read of the page placed before the given place must have resolved
  // at least two cycles before the op reached stage A, because stage H
  // decides from registered counts.
  task automatic check_earlier_reads(input page_t page, input longint unsigned place,
                                     input string what);
    for (int reader = 0; reader < READERS; reader++) begin
      if ((reader_state[reader] != READER_IDLE) && (reader_page[reader] == page) &&
          (reader_seq[reader] < place)) begin
        if ((reader_state[reader] == READER_PLACED) || (reader_state[reader] == READER_AT_A) ||
            (reader_state[reader] == READER_PARKED) || (reader_resolved[reader] + 2 > now)) begin
          fail($sformatf("%s of page %0d passed unresolved reader %0d", what, page, reader));
        end
      end
    end
  endtask

  task automatic clear_model();
    for (int reader = 0; reader < READERS; reader++) begin
      reader_state[reader] = READER_IDLE;
      reader_leave_ignored[reader] = 1'b0;
    end
    for (int page = 0; page < MAX_PAGES; page++) begin
      evict_state[page] = EVICT_NONE;
      zero_pending[page] = 1'b0;
      poison_pending[page] = 1'b0;
    end
    write_check_q = 1'b0;
    expect_op_a_q = 1'b0;
    frame_recent_valid = '{default: 1'b0};
    poison_engine_busy = 1'b0;
    poison_held = 1'b0;
    poison_released = 1'b0;
    engine_waiting = '{default: 1'b0};
    withdraw_queue.delete();
    fill_queue.delete();
    commit_queue.delete();
    waits = '{default: 0};
    enters = 0;
    leaves = 0;
    held_leaves = 0;
    zero_next = now + 50;
  endtask

  task automatic idle_inputs();
    host_haz_read_valid <= 1'b0;
    host_haz_write_valid <= 1'b0;
    pbuf_haz_victim_valid <= 1'b0;
    pbuf_haz_withdraw_valid <= 1'b0;
    pbuf_haz_fill_done_valid <= 1'b0;
    commit_haz_valid <= 1'b0;
    csr_haz_zero_valid <= 1'b0;
    integ_haz_poison_valid <= 1'b0;
    chan_haz_scrub_valid <= 1'b0;
    map_haz_resolve_valid_b <= 1'b0;
    map_haz_resolve_valid <= 1'b0;
    map_haz_poison_done <= 1'b0;
    read_haz_leave_valid <= 1'b0;
  endtask

  function automatic int free_tag();
    int start;
    start = int'($urandom % TAGS);
    for (int step = 0; step < TAGS; step++) begin
      if (reader_state[(start+step)%TAGS] == READER_IDLE) begin
        return (start + step) % TAGS;
      end
    end
    return -1;
  endfunction

  // Scoreboard and stand-ins, one pass per clock edge over the cycle that
  // just ended: stage A first, then the placements, resolutions and leaves
  always @(posedge clk) begin
    if (!rst_n) begin
      if (haz_host_read_ready || haz_host_write_ready || haz_pbuf_victim_ready ||
          haz_pbuf_withdraw_ready || haz_pbuf_fill_done_ready || haz_commit_ready ||
          haz_csr_zero_ready || haz_integ_poison_ready || haz_chan_scrub_ready ||
          haz_map_resolve_ready) begin
        fail("request accepted during reset");
      end
      idle_inputs();
      clear_model();
      drive();
    end else begin
      check_stage_a();
      track_recent();
      track_frame_ops();
      check_placements();
      check_resolutions();
      check_leaves();
      check_waits();
      drive();
    end
    now++;
  end

  task automatic check_stage_a();
    automatic page_t page;

    if (haz_pipe_read_valid_a) begin
      place_read(haz_pipe_read_a);
    end
    check_write_order();

    if (haz_pipe_op_valid_a) begin
      page = haz_pipe_op_a.page;
      unique case (haz_pipe_op_a.kind)
        HAZ_OP_EVICT_COMMIT: begin
          if (expect_op_a_q) begin
            fail("commit issued in place of a placed op");
          end
          if (evict_state[page] != EVICT_COMMIT_WAIT) begin
            fail($sformatf("commit of page %0d without a placed commit", page));
          end
          check_earlier_reads(page, commit_seq[page], "commit");
          evict_state[page] = EVICT_NONE;
          engine_done(0);
          commits_done++;
        end
        HAZ_OP_ZERO: begin
          if (expect_op_a_q) begin
            fail("zero step issued in place of a placed op");
          end
          if (!zero_pending[page]) begin
            fail($sformatf("zero step of page %0d was not placed", page));
          end
          if (evict_state[page] != EVICT_NONE) begin
            fail($sformatf("zero step of page %0d passed its eviction", page));
          end
          if (!haz_csr_zero_done) begin
            fail("zero step issued without its done pulse");
          end
          check_earlier_reads(page, zero_seq[page], "zero step");
          zero_pending[page] = 1'b0;
          directed_step(page);
          engine_done(1);
          zeros_done++;
          zero_next = now + 5 + ($urandom % 200);
          if (held_phase && (page == held_target)) begin
            held_target = page_t'((held_target + 1) % HELD_PAGES);
            held_pages_done++;
            zero_next = now + 5;
          end
        end
        HAZ_OP_POISON: begin
          if (expect_op_a_q) begin
            fail("poison request issued in place of a placed op");
          end
          if (!poison_pending[page]) begin
            fail($sformatf("poison request of page %0d was not placed", page));
          end
          if (evict_state[page] != EVICT_NONE) begin
            fail($sformatf("poison request of page %0d passed its eviction", page));
          end
          check_earlier_reads(page, poison_seq[page], "poison request");
          poison_pending[page] = 1'b0;
          directed_step(page);
          poison_issue_cycle = now;
          engine_done(2);
          poisons_done++;
        end
        default: begin
          if (!expect_op_a_q) begin
            fail("op at stage A that was never placed");
          end else if (haz_pipe_op_a != expected_op_a_q) begin
            fail("op lane payload differs from the placed op");
          end
          if (haz_pipe_op_a.kind == HAZ_OP_SCRUB) begin
            reader_state[SCRUB_READER] = READER_AT_A;
          end
        end
      endcase
    end else if (expect_op_a_q) begin
      fail("placed op missing at stage A");
    end
    if (haz_csr_zero_done && !(haz_pipe_op_valid_a && (haz_pipe_op_a.kind == HAZ_OP_ZERO))) begin
      fail("zero done pulse without its step");
    end
    for (int engine = 0; engine < 3; engine++) begin
      if (engine_waiting[engine] && (now - engine_placed_at[engine] > WAIT_BOUND)) begin
        fail($sformatf("%s starved for %0d cycles", ENGINE_NAMES[engine], WAIT_BOUND));
        engine_waiting[engine] = 1'b0;
      end
    end
  endtask

  // A read at stage A was placed two edges ago, at the place reserved then
  task automatic place_read(input haz_read_t read);
    automatic int tag;
    automatic page_t page;
    tag  = int'(read.tag);
    page = read.page;
    if (reader_state[tag] != READER_ACCEPTED) begin
      fail($sformatf("read %0d at stage A was not accepted or was placed twice", tag));
      return;
    end
    if (read != reader_accepted[tag]) begin
      fail("read lane payload differs from the accepted read");
    end
    if (zero_pending[page] && (zero_seq[page] < lane_seq)) begin
      fail($sformatf("read of page %0d placed behind a pending zero-range step", page));
    end
    read_placed++;
    reader_state[tag] = READER_AT_A;
    reader_seq[tag]   = lane_seq;
    if (reader_accepted_at[tag] + 1 < now) begin
      held_aside++;
      if (now - reader_accepted_at[tag] > max_aside_wait) begin
        max_aside_wait = now - reader_accepted_at[tag];
      end
    end else begin
      for (int other = 0; other < TAGS; other++) begin
        if ((reader_state[other] == READER_ACCEPTED) && (reader_accepted[other].page != page) &&
            (reader_accepted_at[other] + 1 < now)) begin
          passed_held++;
          if (held_phase && (page >= HELD_PAGES)) begin
            free_reads_past++;
          end
          break;
        end
      end
    end
  endtask

  // A write must not pass a read of its page accepted in an earlier cycle.
  // The check runs an edge late, once a read placed in the write's cycle
  // has shown up at stage A.
  task automatic check_write_order();
    if (write_check_q) begin
      for (int tag = 0; tag < TAGS; tag++) begin
        if ((reader_state[tag] == READER_ACCEPTED) &&
            (reader_accepted[tag].page == write_check_page_q) &&
            (reader_accepted_at[tag] < write_check_at_q)) begin
          fail($sformatf("write of page %0d passed held read %0d", write_check_page_q, tag));
        end
      end
    end
    write_check_q = 1'b0;
  endtask

  // A drop reaching stage A must find no op of its page at stage B or C and
  // no read of it at stage B, so at its placement none may be at stage A
  // now or, for ops, in the cycle before.
  task automatic track_recent();
    recent_valid[2] = recent_valid[1];
    recent_page[2]  = recent_page[1];
    recent_valid[1] = haz_pipe_op_valid_a;
    recent_page[1]  = haz_pipe_op_a.page;
    recent_valid[0] = haz_pipe_read_valid_a;
    recent_page[0]  = haz_pipe_read_a.page;
  endtask

  task automatic track_frame_ops();
    frame_recent_valid[2] = frame_recent_valid[1];
    frame_recent_page[2] = frame_recent_page[1];
    frame_recent_valid[1] = frame_recent_valid[0];
    frame_recent_page[1] = frame_recent_page[0];
    frame_recent_valid[0] = haz_pipe_op_valid_a &&
        (haz_pipe_op_a.kind inside {HAZ_OP_ZERO, HAZ_OP_POISON});
    frame_recent_page[0] = haz_pipe_op_a.page;
  endtask

  // The step of the directed page is at stage A in the cycle after it
  // executed, and the eviction offer must then be the op lane's candidate
  task automatic directed_step(input page_t page);
    if (directed && (page == DIRECTED_PAGE)) begin
      directed_step_a = now;
      directed_offer_seen = pbuf_haz_victim_valid && (pbuf_haz_victim.page == DIRECTED_PAGE) &&
          (pbuf_haz_victim.kind == VICTIM_EVICT) && (dut.candidate_q == 3'(SOURCE_VICTIM));
    end
  endtask

  task automatic engine_done(input int engine);
    engine_waiting[engine] = 1'b0;
    if (now - engine_placed_at[engine] > max_engine_wait) begin
      max_engine_wait = now - engine_placed_at[engine];
    end
  endtask

  task automatic engine_placed(input int engine);
    engine_placed_at[engine] = now;
    engine_waiting[engine]   = 1'b1;
  endtask

  task automatic check_placements();
    automatic page_t page;

    // The read first, as page order puts it
    lane_seq = seq++;
    if (host_haz_read_valid) begin
      read_offered++;
    end
    if (host_haz_read_valid && haz_host_read_ready) begin
      page = host_haz_read.page;
      reader_state[host_haz_read.tag] = READER_ACCEPTED;
      reader_page[host_haz_read.tag] = page;
      reader_seq[host_haz_read.tag] = '1;
      reader_accepted_at[host_haz_read.tag] = now;
      reader_accepted[host_haz_read.tag] = '{
          page: page,
          line: host_haz_read.line,
          tag: host_haz_read.tag
      };
    end

    expect_op_a_q   = 1'b0;
    expected_op_a_q = '0;
    if (host_haz_write_valid) begin
      write_offered++;
    end
    if (host_haz_write_valid && haz_host_write_ready) begin
      write_placed++;
      seq++;
      write_check_q = 1'b1;
      write_check_page_q = host_haz_write.page;
      write_check_at_q = now;
      if (zero_pending[host_haz_write.page]) begin
        fail("write placed behind a pending zero-range step");
      end
      expect_op_a_q = 1'b1;
      expected_op_a_q.kind = HAZ_OP_WRITE;
      expected_op_a_q.page = host_haz_write.page;
      expected_op_a_q.line = host_haz_write.line;
      expected_op_a_q.write_tag = host_haz_write.tag;
      expected_op_a_q.strb = host_haz_write.strb;
    end
    if (pbuf_haz_victim_valid && haz_pbuf_victim_ready && (pbuf_haz_victim.kind == VICTIM_DROP))
        begin
      seq++;
      page = pbuf_haz_victim.page;
      if ((evict_state[page] != EVICT_NONE) || zero_pending[page] || poison_pending[page]) begin
        fail($sformatf("frame of page %0d dropped during an eviction, zero or poison step", page));
      end
      for (int stage = 0; stage < 3; stage++) begin
        if (recent_valid[stage] && (recent_page[stage] == page)) begin
          fail($sformatf("frame of page %0d dropped while a request of it is in flight", page));
        end
      end
      drops_done++;
      expect_op_a_q = 1'b1;
      expected_op_a_q.kind = HAZ_OP_DROP;
      expected_op_a_q.page = page;
      expected_op_a_q.frame = pbuf_haz_victim.frame;
    end else if (pbuf_haz_victim_valid && haz_pbuf_victim_ready) begin
      seq++;
      page = pbuf_haz_victim.page;
      if (evict_state[page] != EVICT_NONE) begin
        fail($sformatf("second eviction of page %0d started", page));
      end
      if (zero_pending[page] || poison_pending[page]) begin
        fail($sformatf("eviction of page %0d started behind a zero or poison step", page));
      end
      for (int stage = 0; stage < 3; stage++) begin
        if (frame_recent_valid[stage] && (frame_recent_page[stage] == page)) begin
          fail($sformatf(
               "eviction of page %0d started beside its step at stage %s", page, STAGE_NAMES[stage]
               ));
        end
      end
      if (directed && (page == DIRECTED_PAGE)) begin
        directed_victim_at = now;
      end
      evict_state[page] = EVICT_RUNNING;
      evict_frame[page] = pbuf_haz_victim.frame;
      evict_filled[page] = 1'b0;
      evict_due[page] = now + 2 + ($urandom % 120);
      expect_op_a_q = 1'b1;
      expected_op_a_q.kind = HAZ_OP_EVICT_START;
      expected_op_a_q.page = page;
      expected_op_a_q.frame = pbuf_haz_victim.frame;
    end
    if (pbuf_haz_withdraw_valid && haz_pbuf_withdraw_ready) begin
      seq++;
      page = pbuf_haz_withdraw.page;
      void'(withdraw_queue.pop_front());
      if (evict_state[page] != EVICT_RUNNING) begin
        fail("withdraw of an eviction not in flight");
      end
      evict_state[page] = EVICT_NONE;
      withdraws_done++;
      expect_op_a_q = 1'b1;
      expected_op_a_q.kind = HAZ_OP_EVICT_WITHDRAW;
      expected_op_a_q.page = page;
      expected_op_a_q.frame = pbuf_haz_withdraw.frame;
    end
    if (pbuf_haz_fill_done_valid && haz_pbuf_fill_done_ready) begin
      seq++;
      void'(fill_queue.pop_front());
      expect_op_a_q = 1'b1;
      expected_op_a_q.kind = HAZ_OP_FILL_DONE;
      expected_op_a_q.page = pbuf_haz_fill_done.page;
      expected_op_a_q.frame = pbuf_haz_fill_done.frame;
    end
    if (commit_haz_valid && haz_commit_ready) begin
      page = commit_haz.page;
      void'(commit_queue.pop_front());
      commit_seq[page]  = seq++;
      evict_state[page] = EVICT_COMMIT_WAIT;
      engine_placed(0);
    end
    if (csr_haz_zero_valid && haz_csr_zero_ready) begin
      page = csr_haz_zero_page;
      zero_pending[page] = 1'b1;
      zero_seq[page] = seq++;
      engine_placed(1);
    end
    if (integ_haz_poison_valid && haz_integ_poison_ready) begin
      page = integ_haz_poison.page;
      poison_pending[page] = 1'b1;
      poison_seq[page] = seq++;
      poison_engine_busy = 1'b1;
      poison_held = 1'b0;
      poison_released = 1'b0;
      poison_done_at = 0;
      poison_issue_cycle = 0;
      engine_placed(2);
      if (integ_haz_poison.reader_valid &&
          (reader_state[integ_haz_poison.reader] == READER_REGISTERED)) begin
        poison_held = 1'b1;
        poison_held_epoch = reader_epoch[integ_haz_poison.reader];
        reader_state[integ_haz_poison.reader] = READER_TRANSFERRED;
        reader_due[integ_haz_poison.reader] = now + 1 + ($urandom % 40);
      end
    end
    if (chan_haz_scrub_valid && haz_chan_scrub_ready) begin
      page = chan_haz_scrub_page;
      if (zero_pending[page]) begin
        fail("scrub step placed behind a pending zero-range step");
      end
      reader_state[SCRUB_READER] = READER_PLACED;
      reader_page[SCRUB_READER]  = page;
      reader_seq[SCRUB_READER]   = seq++;
      scrubs_done++;
      expect_op_a_q = 1'b1;
      expected_op_a_q.kind = HAZ_OP_SCRUB;
      expected_op_a_q.page = page;
    end
  endtask

  task automatic resolve(input reader_t reader, input bit stored);
    reader_resolved[reader] = now;
    if (stored) begin
      reader_state[reader] = READER_REGISTERED;
      reader_epoch[reader] = alloc_reader_epoch;
      reader_due[reader]   = now + 1 + ($urandom % 60);
    end else begin
      reader_state[reader] = READER_IDLE;
    end
  endtask

  task automatic check_resolutions();
    automatic bit fire_m;
    fire_m = map_haz_resolve_valid && haz_map_resolve_ready;
    if (map_haz_resolve_valid_b) begin
      resolve(map_haz_resolve_b.reader, map_haz_resolve_b.stored);
    end
    if (fire_m) begin
      resolve(map_haz_resolve.reader, map_haz_resolve.stored);
    end
    if (reader_alloc_enter != ((map_haz_resolve_valid_b && map_haz_resolve_b.stored) ||
                               (fire_m && map_haz_resolve.stored))) begin
      fail("epoch registration does not match the stored resolutions");
    end
    if (map_haz_resolve_valid_b && map_haz_resolve_b.stored && fire_m && map_haz_resolve.stored)
        begin
      fail("two epoch registrations in one cycle");
    end
    if (reader_alloc_enter) begin
      enters++;
    end
  endtask

  // A reader's own leave goes straight through. The epoch a poison request
  // took over goes back only after rga_map has applied or logged it.
  task automatic check_leaves();
    automatic bit leave_expected;
    automatic epoch_t leave_epoch;

    leave_expected = 1'b0;
    leave_epoch = '0;
    if (read_haz_leave_valid) begin
      if (reader_state[read_haz_leave] == READER_REGISTERED) begin
        leave_expected = 1'b1;
        leave_epoch = reader_epoch[read_haz_leave];
      end
      reader_state[read_haz_leave] = READER_IDLE;
    end
    if (reader_alloc_leave) begin
      leaves++;
      if (leave_expected) begin
        if (reader_alloc_leave_epoch != leave_epoch) begin
          fail("reader left with the wrong epoch");
        end
      end else if (poison_held && !poison_released && (poison_done_at != 0) &&
                   (poison_done_at < now)) begin
        if (reader_alloc_leave_epoch != poison_held_epoch) begin
          fail("poison request released the wrong epoch");
        end
        poison_released = 1'b1;
        held_leaves++;
      end else begin
        fail("epoch released with no reader or applied poison request behind it");
      end
    end else if (leave_expected) begin
      fail("reader leave did not reach the epoch counter");
    end
    if (poison_held && !poison_released && (poison_done_at != 0) &&
        (now > poison_done_at + RELEASE_BOUND)) begin
      fail("held epoch not released after the poison request was applied");
      poison_released = 1'b1;
    end
    if (poison_engine_busy && (poison_done_at != 0) && (poison_done_at < now) &&
        (!poison_held || poison_released)) begin
      poison_engine_busy = 1'b0;
    end
  endtask

  task automatic check_waits();
    held_now = 0;
    for (int tag = 0; tag < TAGS; tag++) begin
      if ((reader_state[tag] == READER_ACCEPTED) && (now - reader_accepted_at[tag] == WAIT_BOUND))
          begin
        fail($sformatf("read %0d held aside for %0d cycles", tag, WAIT_BOUND));
      end
      if ((reader_state[tag] == READER_ACCEPTED) && (reader_accepted_at[tag] + 1 < now)) begin
        held_now++;
      end
    end
    if (held_now > max_held_now) begin
      max_held_now = held_now;
    end

    // In the held-page phase no read waits at the port behind a held read.
    // A read waits there only for room downstream and for the turns of
    // parked reads going back, whatever its page.
    if (held_phase && host_haz_read_valid && !haz_host_read_ready) begin
      port_read_wait++;
      if (port_read_wait > max_port_read_wait) begin
        max_port_read_wait = port_read_wait;
      end
      if (port_read_wait == PORT_READ_BOUND) begin
        fail($sformatf(
             "read of page %0d waited %0d cycles at the port", host_haz_read.page, PORT_READ_BOUND
             ));
      end
    end else begin
      port_read_wait = 0;
    end
    waits[0] = (host_haz_read_valid && !haz_host_read_ready) ? waits[0] + 1 : 0;
    waits[1] = (host_haz_write_valid && !haz_host_write_ready) ? waits[1] + 1 : 0;
    waits[2] = (pbuf_haz_withdraw_valid && !haz_pbuf_withdraw_ready) ? waits[2] + 1 : 0;
    waits[3] = (pbuf_haz_fill_done_valid && !haz_pbuf_fill_done_ready) ? waits[3] + 1 : 0;
    waits[4] = (commit_haz_valid && !haz_commit_ready) ? waits[4] + 1 : 0;
    waits[5] = (csr_haz_zero_valid && !haz_csr_zero_ready) ? waits[5] + 1 : 0;
    waits[6] = (integ_haz_poison_valid && !haz_integ_poison_ready) ? waits[6] + 1 : 0;
    waits[7] = (chan_haz_scrub_valid && !haz_chan_scrub_ready) ? waits[7] + 1 : 0;
    for (int index = 0; index < 8; index++) begin
      if (waits[index] > max_request_wait) begin
        max_request_wait = waits[index];
      end
      if (waits[index] == WAIT_BOUND) begin
        fail($sformatf("%s request waited %0d cycles", REQUEST_NAMES[index], WAIT_BOUND));
      end
    end
  endtask

  task automatic drive();
    automatic int tag;
    automatic page_t page;
    automatic int candidates[$];
    automatic int pick;

    // Room downstream
    pbuf_haz_read_ready <= chance(credit_percent + 5) != 0;
    map_haz_read_ready <= chance(credit_percent + 5) != 0;
    pbuf_haz_op_ready <= chance(credit_percent) != 0;
    map_haz_op_ready <= chance(credit_percent) != 0;
    pbuf_haz_frame_ready <= chance(frame_percent) != 0;
    if (!rst_n) begin
      alloc_reader_epoch <= '0;
    end else if (chance(3) != 0) begin
      alloc_reader_epoch <= alloc_reader_epoch + 1'b1;
    end

    // Host reads
    if (!directed && (!host_haz_read_valid || haz_host_read_ready)) begin
      host_haz_read_valid <= 1'b0;
      tag = free_tag();
      if (traffic && (tag >= 0) && (chance(read_percent) != 0)) begin
        host_haz_read_valid <= 1'b1;
        host_haz_read.page  <= (held_phase && (chance(40) != 0)) ? free_page() : pick_page();
        host_haz_read.line  <= line_t'($urandom);
        host_haz_read.tag   <= read_tag_t'(tag);
        // Keep the tag from being picked again while it is offered
        reader_state[tag] = READER_PLACED;
        reader_page[tag]  = '1;
        reader_seq[tag]   = '1;
      end
    end

    // Host writes
    if (!host_haz_write_valid || haz_host_write_ready) begin
      host_haz_write_valid <= traffic && (chance(write_percent) != 0);
      host_haz_write.page  <= held_phase ? free_page() : pick_page();
      host_haz_write.line  <= line_t'($urandom);
      host_haz_write.tag   <= write_tag_t'($urandom);
      host_haz_write.strb  <= {$urandom, $urandom};
    end

    // Eviction starts may be taken back before they are accepted
    if (!directed) begin
      if (haz_pbuf_victim_ready || (evict_hold == 0)) begin
        pbuf_haz_victim_valid <= traffic && (chance(evict_percent) != 0);
        pbuf_haz_victim.kind  <= ((chance(35) != 0) && !held_phase) ? VICTIM_DROP : VICTIM_EVICT;
        pbuf_haz_victim.page  <= pick_page();
        pbuf_haz_victim.frame <= frame_t'($urandom);
        evict_hold = $urandom % 24;
      end else begin
        evict_hold--;
      end
    end

    // Eviction progress: fill done, then commit or withdraw
    for (int index = 0; index < int'(pages); index++) begin
      if ((evict_state[index] == EVICT_RUNNING) && (evict_due[index] <= now) &&
          !(index inside {withdraw_queue}) && !(index inside {commit_queue})) begin
        if (!evict_filled[index] && (chance(50) != 0)) begin
          evict_filled[index] = 1'b1;
          fill_queue.push_back(page_t'(index));
          evict_due[index] = now + 2 + ($urandom % 60);
        end else if (chance(20) != 0) begin
          withdraw_queue.push_back(page_t'(index));
        end else begin
          commit_queue.push_back(page_t'(index));
        end
      end
    end
    if (!pbuf_haz_withdraw_valid || haz_pbuf_withdraw_ready) begin
      pbuf_haz_withdraw_valid <= 1'b0;
      if (withdraw_queue.size() != 0) begin
        page = withdraw_queue[0];
        pbuf_haz_withdraw_valid <= 1'b1;
        pbuf_haz_withdraw.page  <= page;
        pbuf_haz_withdraw.frame <= evict_frame[page];
      end
    end
    if (!pbuf_haz_fill_done_valid || haz_pbuf_fill_done_ready) begin
      pbuf_haz_fill_done_valid <= 1'b0;
      if (fill_queue.size() != 0) begin
        page = fill_queue[0];
        pbuf_haz_fill_done_valid <= 1'b1;
        pbuf_haz_fill_done.page  <= page;
        pbuf_haz_fill_done.frame <= evict_frame[page];
      end
    end
    if (!commit_haz_valid || haz_commit_ready) begin
      commit_haz_valid <= 1'b0;
      if (commit_queue.size() != 0) begin
        page = commit_queue[0];
        commit_haz_valid <= 1'b1;
        commit_haz.page  <= page;
        commit_haz.frame <= evict_frame[page];
        commit_haz.entry <= {$urandom, $urandom, $urandom, $urandom};
      end
    end

    // Zero-range steps, one at a time
    if (!directed && (!csr_haz_zero_valid || haz_csr_zero_ready)) begin
      csr_haz_zero_valid <= 1'b0;
      if (traffic && !haz_csr_zero_ready && (zero_next <= now) && (chance(zero_percent) != 0)) begin
        csr_haz_zero_valid <= 1'b1;
        csr_haz_zero_page  <= pick_page();
        zero_next = '1;
      end
    end

    // Poison requests, mostly naming a registered reader
    if (!directed && (!integ_haz_poison_valid || haz_integ_poison_ready)) begin
      integ_haz_poison_valid <= 1'b0;
      if (traffic && !haz_integ_poison_ready && (chance(poison_percent) != 0)) begin
        candidates.delete();
        for (int reader = 0; reader < READERS; reader++) begin
          if (reader_state[reader] == READER_REGISTERED) begin
            candidates.push_back(reader);
          end
        end
        integ_haz_poison_valid <= 1'b1;
        integ_haz_poison.sub <= sub_t'($urandom);
        integ_haz_poison.start_stripe <= $urandom;
        if ((candidates.size() != 0) && (chance(80) != 0)) begin
          pick = candidates[$urandom%candidates.size()];
          integ_haz_poison.page <= reader_page[pick];
          integ_haz_poison.reader_valid <= 1'b1;
          integ_haz_poison.reader <= reader_t'(pick);
          // Its leave is held back until the request is accepted
          reader_due[pick] = '1;
        end else begin
          integ_haz_poison.page <= pick_page();
          integ_haz_poison.reader_valid <= 1'b0;
          integ_haz_poison.reader <= '0;
        end
      end
    end

    // Scrub steps
    if (!chan_haz_scrub_valid || haz_chan_scrub_ready) begin
      chan_haz_scrub_valid <= traffic && (chance(scrub_percent) != 0);
      chan_haz_scrub_page  <= held_phase ? free_page() : pick_page();
    end

    // Map stand-in: resolve at B or park in an MSHR
    map_haz_resolve_valid_b <= 1'b0;
    if (haz_pipe_read_valid_a) begin
      tag = int'(haz_pipe_read_a.tag);
      if (chance(park_percent) != 0) begin
        reader_state[tag] = READER_PARKED;
        reader_due[tag]   = now + park_min + ($urandom % park_max);
        parked_reads++;
      end else begin
        map_haz_resolve_valid_b  <= 1'b1;
        map_haz_resolve_b.reader <= reader_t'(tag);
        map_haz_resolve_b.stored <= chance(70) != 0;
      end
    end
    if (haz_pipe_op_valid_a && (haz_pipe_op_a.kind == HAZ_OP_SCRUB)) begin
      reader_state[SCRUB_READER] = READER_PARKED;
      reader_due[SCRUB_READER]   = now + 2 + ($urandom % park_max);
    end
    if (!map_haz_resolve_valid || haz_map_resolve_ready) begin
      map_haz_resolve_valid <= 1'b0;
      candidates.delete();
      for (int reader = 0; reader < READERS; reader++) begin
        if ((reader_state[reader] == READER_PARKED) && (reader_due[reader] <= now) &&
            !(map_haz_resolve_valid && haz_map_resolve_ready &&
              (map_haz_resolve.reader == reader_t'(reader)))) begin
          candidates.push_back(reader);
        end
      end
      if (candidates.size() != 0) begin
        pick = candidates[$urandom%candidates.size()];
        map_haz_resolve_valid  <= 1'b1;
        map_haz_resolve.reader <= reader_t'(pick);
        map_haz_resolve.stored <= chance(70) != 0;
      end
    end

    // Poison applied or logged a few cycles after stage A
    map_haz_poison_done <= 1'b0;
    if (poison_engine_busy && (poison_done_at == 0) && (poison_issue_cycle != 0) &&
        (poison_issue_cycle + 2 + ($urandom % 3) <= now)) begin
      map_haz_poison_done <= 1'b1;
      poison_done_at = now + 1;
      poison_issue_cycle = 0;
    end

    // Reader leaves
    read_haz_leave_valid <= 1'b0;
    candidates.delete();
    for (int reader = 0; reader < READERS; reader++) begin
      if (((reader_state[reader] == READER_REGISTERED) ||
           (reader_state[reader] == READER_TRANSFERRED)) && (reader_due[reader] <= now)) begin
        candidates.push_back(reader);
      end
    end
    if (candidates.size() != 0) begin
      pick = candidates[$urandom%candidates.size()];
      read_haz_leave_valid <= 1'b1;
      read_haz_leave <= reader_t'(pick);
      reader_due[pick] = '1;
    end
  endtask

  // Phases
  task automatic run_phase(input string name, input int unsigned cycles);
    longint unsigned start;
    start   = now;
    traffic = 1'b1;
    repeat (cycles) @(posedge clk);
    $display("phase %s: %0d cycles", name, now - start);
  endtask

  task automatic drain(input string name);
    int unsigned count;
    traffic = 1'b0;
    count   = 0;
    while ((haz_top_busy || host_haz_read_valid || host_haz_write_valid || commit_haz_valid ||
            csr_haz_zero_valid || integ_haz_poison_valid || chan_haz_scrub_valid ||
            pbuf_haz_withdraw_valid || pbuf_haz_fill_done_valid ||
            (withdraw_queue.size() != 0) || (commit_queue.size() != 0) ||
            (fill_queue.size() != 0) || poison_engine_busy) && (count < 20000)) begin
      @(posedge clk);
      count++;
    end
    if (count >= 20000) begin
      fail($sformatf("%s: hazard table did not drain", name));
    end
    repeat (80) @(posedge clk);
    if (enters != leaves) begin
      fail($sformatf("%s: %0d epoch registrations but %0d releases", name, enters, leaves));
    end
    $display("%s drained: %0d registrations, %0d releases (%0d held by poison requests)", name,
             enters, leaves, held_leaves);
  endtask

  // A zero-range step or poison request of a page waits for a read of it,
  // while an eviction of the page is offered and refused behind it. When the
  // read resolves, the step executes in cycle t, and in t+1 the offer is the
  // op lane's candidate with the slot bits that refused it cleared. The
  // eviction must wait until the step has left stage C, and no longer.
  task automatic step_then_evict(input bit poison);
    automatic int tag;
    automatic int unsigned count;
    automatic string name;

    name = poison ? "poison request" : "zero-range step";
    directed = 1'b1;
    traffic = 1'b0;
    credit_percent = 100;
    frame_percent = 100;
    park_percent = 100;
    park_min = 12;
    park_max = 4;
    directed_step_a = 0;
    directed_victim_at = 0;
    directed_offer_seen = 1'b0;

    // Read of the page, resolved from an MSHR about 12 cycles after stage A
    @(posedge clk);
    tag = free_tag();
    reader_state[tag] = READER_PLACED;
    reader_page[tag] = '1;
    reader_seq[tag] = '1;
    host_haz_read_valid <= 1'b1;
    host_haz_read.page  <= DIRECTED_PAGE;
    host_haz_read.line  <= '0;
    host_haz_read.tag   <= read_tag_t'(tag);
    if (poison) begin
      integ_haz_poison_valid <= 1'b1;
      integ_haz_poison.page <= DIRECTED_PAGE;
      integ_haz_poison.sub <= '0;
      integ_haz_poison.start_stripe <= '0;
      integ_haz_poison.reader_valid <= 1'b0;
      integ_haz_poison.reader <= '0;
    end else begin
      csr_haz_zero_valid <= 1'b1;
      csr_haz_zero_page  <= DIRECTED_PAGE;
    end

    // The step waits for the read, and the eviction is offered behind it
    count = 0;
    while (!(poison ? haz_integ_poison_ready : haz_csr_zero_ready) && (count < 100)) begin
      if (haz_host_read_ready) begin
        host_haz_read_valid <= 1'b0;
      end
      @(posedge clk);
      count++;
    end
    host_haz_read_valid <= 1'b0;
    integ_haz_poison_valid <= 1'b0;
    csr_haz_zero_valid <= 1'b0;
    pbuf_haz_victim_valid <= 1'b1;
    pbuf_haz_victim.kind <= VICTIM_EVICT;
    pbuf_haz_victim.page <= DIRECTED_PAGE;
    pbuf_haz_victim.frame <= frame_t'(5);

    count = 0;
    while ((directed_victim_at == 0) && (count < 200)) begin
      @(posedge clk);
      count++;
    end
    pbuf_haz_victim_valid <= 1'b0;

    if (directed_step_a == 0) begin
      fail($sformatf("directed %s: the step never reached stage A", name));
    end else if (!directed_offer_seen) begin
      fail($sformatf("directed %s: the eviction was not the candidate after the step", name));
    end else if (directed_victim_at == 0) begin
      fail($sformatf("directed %s: the eviction was never placed", name));
    end else if (directed_victim_at < directed_step_a + PIPE_STAGES) begin
      fail($sformatf(
           "directed %s: eviction placed %0d cycles after the step",
           name,
           directed_victim_at - directed_step_a
           ));
    end else if (directed_victim_at > directed_step_a + STEP_EVICT_BOUND) begin
      fail($sformatf(
           "directed %s: eviction held %0d cycles after the step",
           name,
           directed_victim_at - directed_step_a
           ));
    end
    $display("directed %s: step at stage A in cycle %0d, eviction placed %0d cycles later", name,
             directed_step_a, directed_victim_at - directed_step_a);
    directed = 1'b0;
    park_min = 2;
    park_max = 40;
    park_percent = 30;
    credit_percent = 85;
    frame_percent = 80;
  endtask

  task automatic pulse_reset(input int unsigned cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 11;
    end
    void'($urandom(seed));
    errors = 0;
    now = 0;
    seq = 0;
    traffic = 1'b0;
    pages = 4;
    held_phase = 1'b0;
    held_target = '0;
    held_pages_done = 0;
    free_reads_past = 0;
    max_port_read_wait = 0;
    port_read_wait = 0;
    read_percent = 60;
    hot_page_percent = 0;
    write_percent = 50;
    evict_percent = 10;
    zero_percent = 5;
    poison_percent = 2;
    scrub_percent = 3;
    park_percent = 30;
    park_min = 2;
    park_max = 40;
    credit_percent = 85;
    frame_percent = 80;
    evict_hold = 0;
    directed = 1'b0;

    // A falling edge starts the asynchronous reset from time zero
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // Mixed operations on four pages
    run_phase("mixed", 30000);

    // Reset in mid-traffic, then requests from the first cycle after it
    pulse_reset(3);
    run_phase("after reset", 2000);
    drain("mixed");

    // An eviction offered behind a zero-range step and a poison request
    // that execute the cycle before it is looked at
    step_then_evict(1'b0);
    drain("zero-range step, then eviction");
    step_then_evict(1'b1);
    drain("poison request, then eviction");

    // One hot page read every cycle while its commits, zero-range steps
    // and poison requests must still get through
    hot_page_percent = 90;
    read_percent = 100;
    park_percent = 10;
    zero_percent = 20;
    poison_percent = 5;
    evict_percent = 20;
    run_phase("hot page", 20000);
    drain("hot page");

    // The same with full room downstream, so the hot page is read in every
    // cycle without gaps
    credit_percent = 100;
    frame_percent  = 100;
    run_phase("hot page, full rate", 20000);
    drain("hot page, full rate");
    credit_percent = 85;
    frame_percent = 80;

    // Many pages against few slots, with long map misses
    hot_page_percent = 0;
    pages = MAX_PAGES;
    read_percent = 70;
    park_percent = 60;
    park_max = 300;
    evict_percent = 30;
    run_phase("slot pressure", 30000);
    pulse_reset(2);
    run_phase("slot pressure after reset", 10000);
    drain("slot pressure");

    // Pages held in turn behind their zero-range steps and draining
    // commits, with more reads of each held than the park once had
    // entries, while reads of other pages must go past them
    pages = HELD_PAGES + FREE_PAGES;
    held_phase = 1'b1;
    held_target = '0;
    read_percent = 90;
    park_percent = 10;
    park_max = 40;
    evict_percent = 60;
    zero_percent = 100;
    poison_percent = 0;
    scrub_percent = 3;
    write_percent = 40;
    max_held_now = 0;
    run_phase("held pages", 20000);
    drain("held pages");
    held_phase = 1'b0;
    $display("held pages: %0d pages held in turn, most reads held aside at once %0d",
             held_pages_done, max_held_now);
    $display("held pages: %0d reads of free pages placed past held reads", free_reads_past);
    $display("held pages: longest wait of a read at the port %0d cycles (bound %0d)",
             max_port_read_wait, PORT_READ_BOUND);
    if (held_pages_done < 2 * HELD_PAGES) begin
      fail("fewer held pages than the phase needs");
    end
    if (max_held_now <= 4) begin
      fail("no more reads held aside at once than the old four park entries");
    end
    if (free_reads_past == 0) begin
      fail("no read of a free page passed a held read");
    end

    // Streams for the placement rate
    pages = 4;
    park_percent = 0;
    credit_percent = 100;
    frame_percent = 100;
    zero_percent = 0;
    poison_percent = 0;
    evict_percent = 0;
    scrub_percent = 0;
    write_percent = 0;
    read_offered = 0;
    read_placed = 0;
    read_percent = 100;
    run_phase("read stream", 3000);
    drain("read stream");
    $display("read stream: %0d of %0d offered cycles placed (%.3f per cycle, target 1.000)",
             read_placed, read_offered, real'(read_placed) / real'(read_offered));
    read_percent  = 0;
    write_percent = 100;
    write_offered = 0;
    write_placed  = 0;
    run_phase("write stream", 3000);
    drain("write stream");
    $display("write stream: %0d of %0d offered cycles placed (%.3f per cycle, target 1.000)",
             write_placed, write_offered, real'(write_placed) / real'(write_offered));

    $display("commits %0d, withdraws %0d, drops %0d, zero-range steps %0d, poison requests %0d",
             commits_done, withdraws_done, drops_done, zeros_done, poisons_done);
    $display("scrub steps %0d", scrubs_done);
    $display("reads parked on a map miss: %0d", parked_reads);
    $display(
        "reads held aside behind their page: %0d (longest %0d cycles), reads placed past one: %0d",
        held_aside, max_aside_wait, passed_held);
    if (passed_held == 0) begin
      fail("no read passed a read held behind its page");
    end
    $display("longest wait of an entry-changing op after placement: %0d cycles (bound %0d)",
             max_engine_wait, WAIT_BOUND);
    $display("longest wait of a request for acceptance: %0d cycles (bound %0d)", max_request_wait,
             WAIT_BOUND);
    if (errors == 0) begin
      $display("PASS: tb_hazard");
    end else begin
      $display("FAIL: tb_hazard (%0d errors)", errors);
    end
    $finish;
  end

  // Watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL: tb_hazard watchdog expired at cycle %0d", now);
    $finish;
  end

endmodule
