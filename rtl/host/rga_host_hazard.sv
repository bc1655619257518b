// Hazard table of rga_host, the one place where the operations of a page are
// put in order. Stage H looks each lane's page up in a small CAM of page
// slots, places the read and at most one op in page order, and registers
// them toward rga_pbuf and rga_map as stage A. A slot counts the placed reads
// of its page that have not resolved, in two generations, so an eviction
// commit, zero-range step or poison request waits only for reads placed
// before it and a steady read stream cannot starve it. A read held behind
// an operation of its own page waits beside the lane, so reads of other
// pages pass it.
module rga_host_hazard
  import rga_pkg::*;
  import rga_host_pkg::*;
  import rga_host_hazard_pkg::*;
#(
    parameter int unsigned SLOTS = HAZARD_SLOTS
) (
    input  logic            clk,
    input  logic            rst_n,
    input  logic            host_haz_read_valid,
    output logic            haz_host_read_ready,
    input  host_read_req_t  host_haz_read,
    input  logic            host_haz_write_valid,
    output logic            haz_host_write_ready,
    input  host_write_req_t host_haz_write,
    input  logic            pbuf_haz_victim_valid,
    output logic            haz_pbuf_victim_ready,
    input  haz_victim_t     pbuf_haz_victim,
    input  logic            pbuf_haz_withdraw_valid,
    output logic            haz_pbuf_withdraw_ready,
    input  haz_frame_op_t   pbuf_haz_withdraw,
    input  logic            pbuf_haz_fill_done_valid,
    output logic            haz_pbuf_fill_done_ready,
    input  haz_frame_op_t   pbuf_haz_fill_done,
    input  logic            commit_haz_valid,
    output logic            haz_commit_ready,
    input  evict_commit_t   commit_haz,
    input  logic            csr_haz_zero_valid,
    output logic            haz_csr_zero_ready,
    input  page_t           csr_haz_zero_page,
    output logic            haz_csr_zero_done,
    input  logic            integ_haz_poison_valid,
    output logic            haz_integ_poison_ready,
    input  haz_poison_req_t integ_haz_poison,
    input  logic            chan_haz_scrub_valid,
    output logic            haz_chan_scrub_ready,
    input  page_t           chan_haz_scrub_page,
    input  logic            pbuf_haz_read_ready,
    input  logic            map_haz_read_ready,
    input  logic            pbuf_haz_op_ready,
    input  logic            map_haz_op_ready,
    input  logic            pbuf_haz_frame_ready,
    output logic            haz_pipe_read_valid_a,
    output haz_read_t       haz_pipe_read_a,
    output logic            haz_pipe_op_valid_a,
    output haz_op_t         haz_pipe_op_a,
    input  logic            map_haz_resolve_valid_b,
    input  haz_resolve_t    map_haz_resolve_b,
    input  logic            map_haz_resolve_valid,
    output logic            haz_map_resolve_ready,
    input  haz_resolve_t    map_haz_resolve,
    input  logic            map_haz_poison_done,
    input  logic            map_haz_poison_convert,
    input  logic            read_haz_leave_valid,
    input  reader_t         read_haz_leave,
    output logic            reader_alloc_enter,
    input  epoch_t          alloc_reader_epoch,
    output logic            reader_alloc_leave,
    output epoch_t          reader_alloc_leave_epoch,
    output logic            haz_top_busy
);

  typedef logic [$clog2(SOURCES)-1:0] source_t;

  if (SLOTS > (1 << SLOT_INDEX_WIDTH)) begin : gen_slots_too_many
    $error("rga_host_hazard: SLOTS exceeds the slot index width");
  end

  // Slot state and engines
  haz_slot_t slot_q[SLOTS];
  logic [SLOTS-1:0] live;
  logic [SLOTS-1:0] parked;
  logic [SLOTS-1:0] write_parked_h;
  haz_commit_engine_t commit_q;
  haz_zero_engine_t zero_q;
  haz_poison_engine_t poison_q;
  source_t candidate_q;
  source_t candidate_next;
  logic run_q;
  logic drop_h;
  logic recent_h;
  logic zero_recent_h;
  logic write_bank_clash_h;

  // Free slots
  logic any_free_h;
  logic two_free_h;
  slot_t free_low_h;
  slot_t free_high_h;

  // Read lane, fed by the host or by a parked read
  logic read_valid_h;
  host_read_req_t read_h;
  logic park_select_q;
  host_read_req_t park_read;
  logic park_push_h;
  logic park_pop_h;
  logic park_retry_h;
  logic park_write_clash;
  logic park_top_busy;
  page_t slot_park_page[SLOTS];
  logic slot_park_held[SLOTS];
  logic [SLOTS-1:0] read_match_h;
  logic [SLOTS-1:0] slot_hold;
  logic [SLOTS-1:0] slot_drain;
  logic [SLOTS-1:0] slot_generation;
  logic [SLOTS-1:0] free_low_select_h;
  logic [SLOTS-1:0] free_high_select_h;
  logic [SLOTS-1:0] read_take_h;
  logic read_hit_h;
  slot_t read_hit_slot_h;
  logic read_hold_h;
  logic read_drain_h;
  logic read_hit_generation_h;
  logic read_place_h;
  logic read_new_h;
  slot_t read_slot_h;
  logic read_generation_h;

  // Op lane
  logic [SOURCES-1:0] source_valid_h;
  logic candidate_valid_h;
  source_t candidate_h;
  page_t candidate_page_h;
  logic [SLOTS-1:0] op_match_h;
  logic [SLOTS-1:0] op_take_h;
  logic op_hit_h;
  slot_t op_hit_slot_h;
  logic read_wants_slot_h;
  logic op_joins_read_h;
  slot_t op_slot_h;
  haz_slot_t op_state_h;
  logic op_room_h;
  logic op_credit_h;
  logic [SOURCES-1:0] source_ok_h;
  logic [SOURCES-1:0] source_place_h;
  logic candidate_ok_h;
  logic candidate_place_h;
  logic op_alloc_h;
  logic op_issue_h;
  haz_op_t op_issue_payload_h;

  // Engine execution
  logic commit_exec_h;
  logic poison_exec_h;
  logic zero_exec_h;
  logic engine_exec_h;
  haz_op_t engine_op_h;

  // Slot updates from the op lane
  logic [SLOTS-1:0] update_select_h;
  logic update_valid_h;
  haz_slot_change_t change_h;
  logic scrub_place_h;

  // Release of no_evict once a step has left stage C
  logic release_clear;
  slot_t release_slot;

  // Reader bookkeeping
  logic reader_slot_done_valid_b;
  slot_t reader_slot_done_b;
  logic reader_slot_done_generation_b;
  logic reader_slot_done_valid_m;
  slot_t reader_slot_done_m;
  logic reader_slot_done_generation_m;
  logic reader_poison_held_h;
  epoch_t reader_poison_epoch_h;
  logic poison_reader_release_valid;
  logic poison_reader_release_ready;
  logic reader_top_scrub;
  logic reader_top_busy;
  logic poison_place_h;

  // Live slots
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      parked[slot] = (slot_q[slot].parked != '0);
      live[slot] = (slot_q[slot].unresolved != '0) || parked[slot] || slot_q[slot].evict ||
          slot_q[slot].barrier || slot_q[slot].hold || slot_q[slot].drain ||
          slot_q[slot].no_evict;
    end
  end

  // Free slot pick, lowest for the read lane and highest for the op lane
  // We pick in a binary tree rather than a loop over the slots, because the
  // loop maps to a chain of one gate per slot, which was the longest path
  // of the table.
  localparam int unsigned PICK_WIDTH = 1 << $clog2(SLOTS);

  function automatic slot_t pick_slot(input logic [SLOTS-1:0] candidates, input logic highest);
    logic [PICK_WIDTH-1:0] valid;
    slot_t index[PICK_WIDTH];
    logic take_upper;
    for (int slot = 0; slot < PICK_WIDTH; slot++) begin
      valid[slot] = (slot < SLOTS) && candidates[slot%SLOTS];
      index[slot] = slot_t'(slot);
    end
    for (int width = PICK_WIDTH; width > 1; width = width / 2) begin
      for (int pair = 0; pair < width / 2; pair++) begin
        take_upper  = highest ? valid[2*pair+1] : !valid[2*pair];
        index[pair] = take_upper ? index[2*pair+1] : index[2*pair];
        valid[pair] = valid[2*pair] || valid[2*pair+1];
      end
    end
    return valid[0] ? index[0] : '0;
  endfunction

  assign free_low_h  = pick_slot(~live, 1'b0);
  assign free_high_h = pick_slot(~live, 1'b1);

  assign any_free_h  = (live != '1);
  assign two_free_h  = any_free_h && (free_low_h != free_high_h);

  // Read lane lookup
  // The hit slot's flags are taken through the one-hot match rather than
  // by its encoded index, because the encode and the 64-way select after
  // it were the longest path from the read port.
  always_comb begin
    read_hit_slot_h = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      read_match_h[slot] = live[slot] && (slot_q[slot].page == read_h.page);
      if (read_match_h[slot]) begin
        read_hit_slot_h = read_hit_slot_h | slot_t'(slot);
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_hold[slot] = slot_q[slot].hold;
      slot_drain[slot] = slot_q[slot].drain;
      slot_generation[slot] = slot_q[slot].generation;
      free_low_select_h[slot] = (free_low_h == slot_t'(slot));
      free_high_select_h[slot] = (free_high_h == slot_t'(slot));
    end
  end

  assign read_hit_h = (read_match_h != '0);
  assign read_hold_h = ((read_match_h & slot_hold) != '0);
  assign read_drain_h = ((read_match_h & slot_drain) != '0);
  assign read_hit_generation_h = ((read_match_h & slot_generation) != '0);

  // Nothing is placed until the cycle after reset ends
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // Lane source, chosen a cycle ahead so the CAM starts from a register
  assign read_valid_h = park_select_q || host_haz_read_valid;
  assign read_h = park_select_q ? park_read : host_haz_read;

  // Read placement
  // A read never waits for the op lane. A host read held behind a
  // zero-range step or a draining commit of its page is parked, and the
  // host offers the next read. Otherwise a read waits in the lane only for
  // a free slot or for room downstream.
  assign read_place_h = run_q && read_valid_h &&
      !(read_hit_h && (read_hold_h || read_drain_h)) &&
      (read_hit_h || any_free_h) && pbuf_haz_read_ready && map_haz_read_ready;
  assign read_new_h = read_place_h && !read_hit_h;
  assign read_slot_h = read_hit_h ? read_hit_slot_h : free_low_h;
  assign read_take_h = read_match_h | (read_hit_h ? '0 : free_low_select_h);
  assign read_generation_h = read_hit_h && read_hit_generation_h;
  assign park_push_h = run_q && !park_select_q && host_haz_read_valid && read_hit_h &&
      (read_hold_h || read_drain_h);
  assign park_pop_h = park_select_q && read_place_h;
  assign park_retry_h = park_select_q && read_hit_h && (read_hold_h || read_drain_h);
  assign haz_host_read_ready = !park_select_q && (read_place_h || park_push_h);

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_park_page[slot] = slot_q[slot].page;
      slot_park_held[slot] = slot_q[slot].hold || slot_q[slot].drain;
    end
  end

  rga_host_hazard_park #(
      .SLOTS(SLOTS)
  ) park (
      .clk(clk),
      .rst_n(rst_n),
      .lane_park_push_h(park_push_h || park_retry_h),
      .lane_park_line_h(read_h.line),
      .lane_park_tag_h(read_h.tag),
      .lane_park_slot_h(read_hit_slot_h),
      .lane_park_leave_h(park_pop_h || park_retry_h),
      .park_lane_select_q(park_select_q),
      .park_lane_read(park_read),
      .slot_park_page(slot_park_page),
      .slot_park_held(slot_park_held),
      .park_top_busy(park_top_busy)
  );

  // Op-lane candidate
  // The source to check is picked a cycle ahead, round robin over the
  // sources valid then, so the CAM lookup starts from a register and not
  // from the request valids. A source that is the only one valid is picked
  // again, which keeps a write stream at one per cycle.
  assign source_valid_h[SOURCE_WRITE] = host_haz_write_valid;
  assign source_valid_h[SOURCE_VICTIM] = pbuf_haz_victim_valid;
  assign source_valid_h[SOURCE_WITHDRAW] = pbuf_haz_withdraw_valid;
  assign source_valid_h[SOURCE_FILL] = pbuf_haz_fill_done_valid;
  assign source_valid_h[SOURCE_COMMIT] = commit_haz_valid;
  assign source_valid_h[SOURCE_ZERO] = csr_haz_zero_valid;
  assign source_valid_h[SOURCE_POISON] = integ_haz_poison_valid;
  assign source_valid_h[SOURCE_SCRUB] = chan_haz_scrub_valid;
  assign candidate_h = candidate_q;
  assign candidate_valid_h = run_q && source_valid_h[candidate_q];

  always_comb begin
    candidate_next = candidate_q;
    for (int step = SOURCES; step >= 1; step--) begin
      if (source_valid_h[candidate_q+source_t'(step)]) begin
        candidate_next = candidate_q + source_t'(step);
      end
    end
  end

  always_comb begin
    unique case (candidate_h)
      SOURCE_WRITE:    candidate_page_h = host_haz_write.page;
      SOURCE_VICTIM:   candidate_page_h = pbuf_haz_victim.page;
      SOURCE_WITHDRAW: candidate_page_h = pbuf_haz_withdraw.page;
      SOURCE_FILL:     candidate_page_h = pbuf_haz_fill_done.page;
      SOURCE_COMMIT:   candidate_page_h = commit_haz.page;
      SOURCE_ZERO:     candidate_page_h = csr_haz_zero_page;
      SOURCE_POISON:   candidate_page_h = integ_haz_poison.page;
      default:         candidate_page_h = chan_haz_scrub_page;
    endcase
  end

  // Op-lane lookup
  always_comb begin
    op_hit_slot_h = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      op_match_h[slot] = live[slot] && (slot_q[slot].page == candidate_page_h);
      if (op_match_h[slot]) begin
        op_hit_slot_h = op_hit_slot_h | slot_t'(slot);
      end
    end
  end

  // A read on a page without a slot takes the lowest free slot, and an op
  // of the same page must share it rather than take another. The op lane
  // only looks at whether the read wants a slot, not whether it is placed,
  // to keep the read lane's hold and room checks off its path. Both may
  // then allocate the same slot for the same page, and the read's
  // allocation stands for both.
  assign op_hit_h = (op_match_h != '0);
  assign read_wants_slot_h = read_valid_h && !read_hit_h;
  assign op_joins_read_h = read_wants_slot_h && (read_h.page == candidate_page_h);
  assign op_slot_h = op_hit_h ? op_hit_slot_h : (op_joins_read_h ? free_low_h : free_high_h);
  assign op_take_h = op_match_h |
      (op_hit_h ? '0 : (op_joins_read_h ? free_low_select_h : free_high_select_h));
  assign op_state_h = op_hit_h ? slot_q[op_hit_slot_h] : '0;
  assign op_room_h = op_hit_h ||
      (any_free_h && (op_joins_read_h || !read_wants_slot_h || two_free_h));
  assign op_credit_h = pbuf_haz_op_ready && map_haz_op_ready;

  // Writes of a page with parked reads
  // The write page has a compare of its own rather than sharing the op
  // lane's match, which keeps the check off the op lane's path.
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      write_parked_h[slot] = parked[slot] && (slot_q[slot].page == host_haz_write.page);
    end
  end

  assign park_write_clash = (write_parked_h != '0);

  // Entry-changing operations
  rga_host_hazard_engines #(
      .SLOTS(SLOTS)
  ) engines (
      .clk(clk),
      .rst_n(rst_n),
      .lane_engine_commit_place_h(haz_commit_ready),
      .lane_engine_commit_h(commit_haz),
      .lane_engine_zero_place_h(haz_csr_zero_ready),
      .lane_engine_zero_page_h(csr_haz_zero_page),
      .lane_engine_poison_place_h(poison_place_h),
      .lane_engine_poison_page_h(integ_haz_poison.page),
      .lane_engine_poison_sub_h(integ_haz_poison.sub),
      .lane_engine_poison_stripe_h(integ_haz_poison.start_stripe),
      .lane_engine_slot_h(op_slot_h),
      .lane_engine_generation_h(op_state_h.generation),
      .lane_engine_barrier_h(op_state_h.barrier),
      .reader_poison_held_h(reader_poison_held_h),
      .reader_poison_epoch_h(reader_poison_epoch_h),
      .lane_engine_read_bank_h(read_h.line[FRAME_BANK_WIDTH-1:0]),
      .slot_engine_state(slot_q),
      .lane_engine_credit_h(op_credit_h),
      .pbuf_haz_frame_ready(pbuf_haz_frame_ready),
      .window_engine_zero_recent_h(zero_recent_h),
      .engine_lane_commit_exec_h(commit_exec_h),
      .engine_lane_poison_exec_h(poison_exec_h),
      .engine_lane_zero_exec_h(zero_exec_h),
      .engine_lane_op_h(engine_op_h),
      .haz_csr_zero_done(haz_csr_zero_done),
      .map_haz_poison_done(map_haz_poison_done),
      .map_haz_poison_convert(map_haz_poison_convert),
      .poison_reader_release_valid(poison_reader_release_valid),
      .poison_reader_release_ready(poison_reader_release_ready),
      .engine_commit_q(commit_q),
      .engine_zero_q(zero_q),
      .engine_poison_q(poison_q)
  );

  assign engine_exec_h = commit_exec_h || poison_exec_h || zero_exec_h;

  // Pages still in stages A to C
  rga_host_hazard_window window (
      .clk(clk),
      .rst_n(rst_n),
      .lane_window_read_place_h(read_place_h),
      .lane_window_read_page_h(read_h.page),
      .lane_window_op_issue_h(op_issue_h),
      .lane_window_op_page_h(op_issue_payload_h.page),
      .lane_window_candidate_page_h(candidate_page_h),
      .engine_window_zero_page(zero_q.page),
      .window_lane_recent_h(recent_h),
      .window_engine_zero_recent_h(zero_recent_h)
  );

  assign drop_h = (pbuf_haz_victim.kind == VICTIM_DROP);

  // A write waits a cycle when the read placed beside it uses the same
  // page-buffer bank. Reads keep priority, and the front end only presents
  // writes older than every waiting read, so writes cannot starve. A parked
  // read no longer counts as waiting there, so a write of its page waits
  // here until it has been placed.
  assign write_bank_clash_h = read_place_h &&
      (read_h.line[FRAME_BANK_WIDTH-1:0] == host_haz_write.line[FRAME_BANK_WIDTH-1:0]);

  // Candidate eligibility
  // Each source's ready is formed from its own term, not through the
  // candidate select, so the read lane's late signals reach only the
  // readies of the sources that use them.
  assign source_ok_h[SOURCE_WRITE] = !op_state_h.hold && op_credit_h && pbuf_haz_frame_ready &&
      !write_bank_clash_h && !park_write_clash;
  assign source_ok_h[SOURCE_VICTIM] = (drop_h ? !recent_h : op_room_h) && !op_state_h.evict &&
      !op_state_h.no_evict && op_credit_h;
  assign source_ok_h[SOURCE_WITHDRAW] = op_credit_h;
  assign source_ok_h[SOURCE_FILL] = op_credit_h;
  assign source_ok_h[SOURCE_COMMIT] = !commit_q.valid && op_hit_h;
  assign source_ok_h[SOURCE_ZERO] = !zero_q.valid && op_room_h && !op_state_h.barrier;
  assign source_ok_h[SOURCE_POISON] = !poison_q.valid && op_room_h && !op_state_h.barrier;
  assign source_ok_h[SOURCE_SCRUB] = op_room_h && !op_state_h.hold && !op_state_h.drain &&
      op_credit_h && !reader_top_scrub;

  always_comb begin
    for (int source = 0; source < SOURCES; source++) begin
      source_place_h[source] = candidate_valid_h && !engine_exec_h &&
          (candidate_h == source_t'(source)) && source_ok_h[source];
    end
  end

  assign candidate_ok_h = source_ok_h[candidate_h];
  assign candidate_place_h = candidate_valid_h && !engine_exec_h && candidate_ok_h;
  assign op_alloc_h = candidate_place_h && !op_hit_h &&
      (((candidate_h == SOURCE_VICTIM) && !drop_h) || (candidate_h == SOURCE_ZERO) ||
       (candidate_h == SOURCE_POISON) || (candidate_h == SOURCE_SCRUB));
  assign scrub_place_h = source_place_h[SOURCE_SCRUB];
  assign poison_place_h = source_place_h[SOURCE_POISON];

  assign haz_host_write_ready = source_place_h[SOURCE_WRITE];
  assign haz_pbuf_victim_ready = source_place_h[SOURCE_VICTIM];
  assign haz_pbuf_withdraw_ready = source_place_h[SOURCE_WITHDRAW];
  assign haz_pbuf_fill_done_ready = source_place_h[SOURCE_FILL];
  assign haz_commit_ready = source_place_h[SOURCE_COMMIT];
  assign haz_csr_zero_ready = source_place_h[SOURCE_ZERO];
  assign haz_integ_poison_ready = poison_place_h;
  assign haz_chan_scrub_ready = scrub_place_h;

  // Poison request applied or logged, without a conversion to run
  logic poison_release_h;

  assign poison_release_h = map_haz_poison_done && !map_haz_poison_convert;

  // Slot changes of this cycle's op
  always_comb begin
    update_valid_h = engine_exec_h || candidate_place_h;
    change_h = '0;
    if (commit_exec_h) begin
      change_h.clear_evict   = 1'b1;
      change_h.clear_barrier = !commit_q.wait_all;
    end else if (poison_exec_h) begin
      change_h.clear_barrier = poison_q.convert;
    end else if (zero_exec_h) begin
      change_h.clear_barrier = 1'b1;
      change_h.clear_hold    = 1'b1;
    end else begin
      unique case (candidate_h)
        SOURCE_VICTIM: change_h.set_evict = !drop_h;
        SOURCE_WITHDRAW: change_h.clear_evict = op_hit_h;
        SOURCE_COMMIT: begin
          change_h.flip = !op_state_h.barrier;
          change_h.set_drain = op_state_h.barrier;
        end
        SOURCE_ZERO: begin
          change_h.flip = 1'b1;
          change_h.set_hold = 1'b1;
          change_h.set_no_evict = 1'b1;
        end
        SOURCE_POISON: begin
          change_h.flip = 1'b1;
          change_h.set_no_evict = 1'b1;
        end
        default: ;
      endcase
    end
  end

  // Release of no_evict
  rga_host_hazard_release evict_release (
      .clk(clk),
      .rst_n(rst_n),
      .engine_release_start_h((poison_exec_h && poison_q.convert) || zero_exec_h),
      .engine_release_slot_h(poison_exec_h ? poison_q.slot : zero_q.slot),
      .engine_release_zero_valid(zero_q.valid),
      .engine_release_zero_slot(zero_q.slot),
      .engine_release_poison_valid(poison_q.valid),
      .engine_release_poison_done(poison_q.done),
      .engine_release_poison_convert(poison_q.convert),
      .engine_release_poison_slot(poison_q.slot),
      .release_slot_clear(release_clear),
      .release_slot(release_slot)
  );

  // Slot of this cycle's update
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (commit_exec_h) begin
        update_select_h[slot] = (commit_q.slot == slot_t'(slot));
      end else if (poison_exec_h) begin
        update_select_h[slot] = (poison_q.slot == slot_t'(slot));
      end else if (zero_exec_h) begin
        update_select_h[slot] = (zero_q.slot == slot_t'(slot));
      end else begin
        update_select_h[slot] = op_take_h[slot];
      end
    end
  end

  // Slot state
  rga_host_hazard_slots #(
      .SLOTS(SLOTS)
  ) slots (
      .clk(clk),
      .rst_n(rst_n),
      .slot_live(live),
      .lane_slot_read_new_h(read_new_h),
      .lane_slot_read_free_h(free_low_select_h),
      .lane_slot_read_page_h(read_h.page),
      .lane_slot_read_place_h(read_place_h),
      .lane_slot_read_take_h(read_take_h),
      .lane_slot_read_match_h(read_match_h),
      .lane_slot_park_push_h(park_push_h),
      .lane_slot_park_pop_h(park_pop_h),
      .lane_slot_op_alloc_h(op_alloc_h),
      .lane_slot_op_take_h(op_take_h),
      .lane_slot_op_page_h(candidate_page_h),
      .lane_slot_op_generation_h(op_state_h.generation),
      .lane_slot_scrub_place_h(scrub_place_h),
      .lane_slot_update_valid_h(update_valid_h),
      .lane_slot_update_select_h(update_select_h),
      .lane_slot_change_h(change_h),
      .release_slot_clear(release_clear),
      .release_slot(release_slot),
      .engine_slot_poison_release_h(poison_release_h),
      .engine_slot_poison_slot(poison_q.slot),
      .reader_slot_done_valid_b(reader_slot_done_valid_b),
      .reader_slot_done_b(reader_slot_done_b),
      .reader_slot_done_generation_b(reader_slot_done_generation_b),
      .reader_slot_done_valid_m(reader_slot_done_valid_m),
      .reader_slot_done_m(reader_slot_done_m),
      .reader_slot_done_generation_m(reader_slot_done_generation_m),
      .slot_lane_state(slot_q)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      candidate_q <= SOURCE_WRITE;
    end else begin
      candidate_q <= candidate_next;
    end
  end

  // Stage A payload of the op lane
  assign op_issue_h = engine_exec_h || (candidate_place_h && (candidate_h != SOURCE_COMMIT) &&
      (candidate_h != SOURCE_ZERO) && (candidate_h != SOURCE_POISON));

  always_comb begin
    op_issue_payload_h = '0;
    if (engine_exec_h) begin
      op_issue_payload_h = engine_op_h;
    end else begin
      op_issue_payload_h.page = candidate_page_h;
      unique case (candidate_h)
        SOURCE_WRITE: begin
          op_issue_payload_h.kind = HAZ_OP_WRITE;
          op_issue_payload_h.line = host_haz_write.line;
          op_issue_payload_h.write_tag = host_haz_write.tag;
          op_issue_payload_h.strb = host_haz_write.strb;
        end
        SOURCE_VICTIM: begin
          op_issue_payload_h.kind  = drop_h ? HAZ_OP_DROP : HAZ_OP_EVICT_START;
          op_issue_payload_h.frame = pbuf_haz_victim.frame;
        end
        SOURCE_WITHDRAW: begin
          op_issue_payload_h.kind  = HAZ_OP_EVICT_WITHDRAW;
          op_issue_payload_h.frame = pbuf_haz_withdraw.frame;
        end
        SOURCE_FILL: begin
          op_issue_payload_h.kind  = HAZ_OP_FILL_DONE;
          op_issue_payload_h.frame = pbuf_haz_fill_done.frame;
        end
        default: op_issue_payload_h.kind = HAZ_OP_SCRUB;
      endcase
    end
  end

  // Stage A registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      haz_pipe_read_valid_a <= 1'b0;
      haz_pipe_op_valid_a   <= 1'b0;
    end else begin
      haz_pipe_read_valid_a <= read_place_h;
      haz_pipe_op_valid_a   <= op_issue_h;
    end
  end

  always_ff @(posedge clk) begin
    if (read_place_h) begin
      haz_pipe_read_a.page <= read_h.page;
      haz_pipe_read_a.line <= read_h.line;
      haz_pipe_read_a.tag  <= read_h.tag;
    end
    if (op_issue_h) begin
      haz_pipe_op_a <= op_issue_payload_h;
    end
  end

  // Readers and epochs
  rga_host_hazard_readers readers (
      .clk(clk),
      .rst_n(rst_n),
      .top_reader_run(run_q),
      .lane_reader_read_place_h(read_place_h),
      .lane_reader_read_id_h(reader_t'(read_h.tag)),
      .lane_reader_read_slot_h(read_slot_h),
      .lane_reader_read_generation_h(read_generation_h),
      .lane_reader_scrub_place_h(scrub_place_h),
      .lane_reader_scrub_slot_h(op_slot_h),
      .lane_reader_scrub_generation_h(op_state_h.generation),
      .map_haz_resolve_valid_b(map_haz_resolve_valid_b),
      .map_haz_resolve_b(map_haz_resolve_b),
      .map_haz_resolve_valid(map_haz_resolve_valid),
      .haz_map_resolve_ready(haz_map_resolve_ready),
      .map_haz_resolve(map_haz_resolve),
      .reader_slot_done_valid_b(reader_slot_done_valid_b),
      .reader_slot_done_b(reader_slot_done_b),
      .reader_slot_done_generation_b(reader_slot_done_generation_b),
      .reader_slot_done_valid_m(reader_slot_done_valid_m),
      .reader_slot_done_m(reader_slot_done_m),
      .reader_slot_done_generation_m(reader_slot_done_generation_m),
      .read_haz_leave_valid(read_haz_leave_valid),
      .read_haz_leave(read_haz_leave),
      .poison_reader_take_h(poison_place_h && integ_haz_poison.reader_valid),
      .poison_reader_take_id_h(integ_haz_poison.reader),
      .reader_poison_held_h(reader_poison_held_h),
      .reader_poison_epoch_h(reader_poison_epoch_h),
      .poison_reader_release_valid(poison_reader_release_valid),
      .poison_reader_release_ready(poison_reader_release_ready),
      .poison_reader_release_epoch(poison_q.epoch),
      .reader_alloc_enter(reader_alloc_enter),
      .alloc_reader_epoch(alloc_reader_epoch),
      .reader_alloc_leave(reader_alloc_leave),
      .reader_alloc_leave_epoch(reader_alloc_leave_epoch),
      .reader_top_scrub(reader_top_scrub),
      .reader_top_busy(reader_top_busy)
  );

  assign haz_top_busy = (live != '0) || commit_q.valid || zero_q.valid || poison_q.valid ||
      reader_top_busy || park_top_busy || haz_pipe_read_valid_a || haz_pipe_op_valid_a;

endmodule
