// Hazard-table checks: request handshakes, slot invariants and engine state
module rga_host_hazard_checker
  import rga_pkg::*;
  import rga_host_pkg::*;
  import rga_host_hazard_pkg::*;
#(
    parameter int unsigned SLOTS = HAZARD_SLOTS
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           host_haz_read_valid,
    input logic                           haz_host_read_ready,
    input host_read_req_t                 host_haz_read,
    input logic                           host_haz_write_valid,
    input logic                           haz_host_write_ready,
    input host_write_req_t                host_haz_write,
    input logic                           pbuf_haz_victim_valid,
    input logic                           haz_pbuf_victim_ready,
    input haz_victim_t                    pbuf_haz_victim,
    input logic                           pbuf_haz_withdraw_valid,
    input logic                           haz_pbuf_withdraw_ready,
    input haz_frame_op_t                  pbuf_haz_withdraw,
    input logic                           pbuf_haz_fill_done_valid,
    input logic                           haz_pbuf_fill_done_ready,
    input haz_frame_op_t                  pbuf_haz_fill_done,
    input logic                           commit_haz_valid,
    input logic                           haz_commit_ready,
    input evict_commit_t                  commit_haz,
    input logic                           csr_haz_zero_valid,
    input logic                           haz_csr_zero_ready,
    input page_t                          csr_haz_zero_page,
    input logic                           integ_haz_poison_valid,
    input logic                           haz_integ_poison_ready,
    input haz_poison_req_t                integ_haz_poison,
    input logic                           chan_haz_scrub_valid,
    input logic                           haz_chan_scrub_ready,
    input page_t                          chan_haz_scrub_page,
    input logic                           map_haz_resolve_valid,
    input logic                           haz_map_resolve_ready,
    input haz_resolve_t                   map_haz_resolve,
    input logic                           map_haz_resolve_valid_b,
    input haz_resolve_t                   map_haz_resolve_b,
    input logic                           map_haz_poison_done,
    input logic                           map_haz_poison_convert,
    input logic                           pbuf_haz_read_ready,
    input logic                           map_haz_read_ready,
    input logic                           pbuf_haz_op_ready,
    input logic                           map_haz_op_ready,
    input logic                           haz_pipe_read_valid_a,
    input haz_read_t                      haz_pipe_read_a,
    input haz_op_t                        haz_pipe_op_a,
    input logic                           haz_pipe_op_valid_a,
    input logic                           reader_alloc_enter,
    input logic                           reader_alloc_leave,
    input logic               [SLOTS-1:0] read_match_h,
    input logic                           read_place_h,
    input logic                           park_push_h,
    input logic                           park_pop_h,
    input slot_t                          read_slot_h,
    input logic                           park_select_q,
    input logic                           park_write_clash,
    input logic               [SLOTS-1:0] op_match_h,
    input haz_slot_t                      slot_q                       [SLOTS],
    input logic                           op_hit_h,
    input haz_slot_t                      op_state_h,
    input haz_commit_engine_t             commit_q,
    input haz_zero_engine_t               zero_q,
    input haz_poison_engine_t             poison_q,
    input logic                           reader_slot_done_valid_b,
    input slot_t                          reader_slot_done_b,
    input logic                           reader_slot_done_generation_b,
    input logic                           reader_slot_done_valid_m,
    input slot_t                          reader_slot_done_m,
    input logic                           reader_slot_done_generation_m
);

  // Request handshakes
  read_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_haz_read_valid && !haz_host_read_ready |=> host_haz_read_valid && $stable(
      host_haz_read
  ));

  write_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_haz_write_valid && !haz_host_write_ready |=> host_haz_write_valid && $stable(
      host_haz_write
  ));

  withdraw_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      pbuf_haz_withdraw_valid && !haz_pbuf_withdraw_ready |=> pbuf_haz_withdraw_valid && $stable(
      pbuf_haz_withdraw
  ));

  fill_done_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      pbuf_haz_fill_done_valid && !haz_pbuf_fill_done_ready |=> pbuf_haz_fill_done_valid &&
      $stable(
      pbuf_haz_fill_done
  ));

  commit_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_haz_valid && !haz_commit_ready |=> commit_haz_valid && $stable(
      commit_haz
  ));

  zero_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      csr_haz_zero_valid && !haz_csr_zero_ready |=> csr_haz_zero_valid && $stable(
      csr_haz_zero_page
  ));

  poison_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      integ_haz_poison_valid && !haz_integ_poison_ready |=> integ_haz_poison_valid && $stable(
      integ_haz_poison
  ));

  scrub_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      chan_haz_scrub_valid && !haz_chan_scrub_ready |=> chan_haz_scrub_valid && $stable(
      chan_haz_scrub_page
  ));

  resolve_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      map_haz_resolve_valid && !haz_map_resolve_ready |=> map_haz_resolve_valid && $stable(
      map_haz_resolve
  ));

  resolve_ports_differ_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      map_haz_resolve_valid_b && map_haz_resolve_valid |->
      map_haz_resolve_b.reader != map_haz_resolve.reader);

  // Stage A only with room announced in the cycle before
  read_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) haz_pipe_read_valid_a |-> $past(
      pbuf_haz_read_ready && map_haz_read_ready
  ));

  op_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) haz_pipe_op_valid_a |-> $past(
      pbuf_haz_op_ready && map_haz_op_ready
  ));

  // The page buffer never has to refuse stage A
  page_buffer_banks_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      haz_pipe_read_valid_a && haz_pipe_op_valid_a &&
      ((haz_pipe_op_a.kind == HAZ_OP_WRITE) || (haz_pipe_op_a.kind == HAZ_OP_CONVERT)) |->
      (haz_pipe_read_a.line[FRAME_BANK_WIDTH-1:0] != haz_pipe_op_a.line[FRAME_BANK_WIDTH-1:0]));

  logic [1:0] write_a_q;
  page_t write_page_a_q[2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_a_q <= '0;
      write_page_a_q[0] <= '0;
      write_page_a_q[1] <= '0;
    end else begin
      write_a_q <= {write_a_q[0], haz_pipe_op_valid_a && (haz_pipe_op_a.kind == HAZ_OP_WRITE)};
      write_page_a_q[0] <= haz_pipe_op_a.page;
      write_page_a_q[1] <= write_page_a_q[0];
    end
  end

  zero_after_writes_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      haz_pipe_op_valid_a && (haz_pipe_op_a.kind == HAZ_OP_ZERO) |->
      !(write_a_q[0] && (write_page_a_q[0] == haz_pipe_op_a.page)) &&
      !(write_a_q[1] && (write_page_a_q[1] == haz_pipe_op_a.page)));

  // No eviction starts while a zero-range step or poison request of its
  // page is at stage A, B or C
  logic frame_op_a;
  logic [1:0] frame_op_a_q;
  page_t frame_page_a_q[2];

  assign frame_op_a = haz_pipe_op_valid_a &&
      ((haz_pipe_op_a.kind == HAZ_OP_ZERO) || (haz_pipe_op_a.kind == HAZ_OP_POISON));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_op_a_q <= '0;
      frame_page_a_q[0] <= '0;
      frame_page_a_q[1] <= '0;
    end else begin
      frame_op_a_q <= {frame_op_a_q[0], frame_op_a};
      frame_page_a_q[0] <= haz_pipe_op_a.page;
      frame_page_a_q[1] <= frame_page_a_q[0];
    end
  end

  evict_after_frame_ops_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      pbuf_haz_victim_valid && haz_pbuf_victim_ready && (pbuf_haz_victim.kind == VICTIM_EVICT) |->
      !(frame_op_a && (haz_pipe_op_a.page == pbuf_haz_victim.page)) &&
      !(frame_op_a_q[0] && (frame_page_a_q[0] == pbuf_haz_victim.page)) &&
      !(frame_op_a_q[1] && (frame_page_a_q[1] == pbuf_haz_victim.page)));

  one_epoch_entry_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      reader_alloc_enter |-> map_haz_resolve_valid_b || map_haz_resolve_valid);

  // A page has at most one slot
  read_lookup_unique_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(read_match_h));

  op_lookup_unique_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(op_match_h));

  // Resolutions only count off reads that were counted in
  resolve_counted_b_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      reader_slot_done_valid_b |->
      slot_q[reader_slot_done_b].unresolved[reader_slot_done_generation_b] != '0);

  resolve_counted_m_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      reader_slot_done_valid_m |->
      slot_q[reader_slot_done_m].unresolved[reader_slot_done_generation_m] != '0);

  resolve_counted_both_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      reader_slot_done_valid_b && reader_slot_done_valid_m &&
      (reader_slot_done_b == reader_slot_done_m) &&
      (reader_slot_done_generation_b == reader_slot_done_generation_m) |->
      slot_q[reader_slot_done_b].unresolved[reader_slot_done_generation_b] > 1);

  // Evictions are withdrawn or committed only while in flight
  withdraw_in_flight_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      haz_pbuf_withdraw_ready |-> op_hit_h && op_state_h.evict);

  commit_in_flight_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      haz_commit_ready |-> op_hit_h && op_state_h.evict);

  // Engines keep their slots
  commit_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      commit_q.valid |-> slot_q[commit_q.slot].evict &&
      (slot_q[commit_q.slot].page == commit_q.commit.page));

  zero_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      zero_q.valid |-> slot_q[zero_q.slot].hold && slot_q[zero_q.slot].barrier &&
      (slot_q[zero_q.slot].page == zero_q.page));

  // The slot stays held until the map result, and through a conversion
  poison_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      poison_q.valid && (!poison_q.done || poison_q.convert) |->
      slot_q[poison_q.slot].no_evict && slot_q[poison_q.slot].barrier &&
      (slot_q[poison_q.slot].page == poison_q.page));

  poison_done_expected_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      map_haz_poison_done |-> poison_q.valid && poison_q.issued && !poison_q.done);

  poison_convert_with_done_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      map_haz_poison_convert |-> map_haz_poison_done);

  // Slot flags
  // A parked read leaves the lane only when its page is held, and a write
  // of a parked page is never placed
  park_only_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      park_push_h |-> !read_place_h && !park_select_q);

  park_write_order_a :
  assert property (@(posedge clk) disable iff (!rst_n) park_write_clash |-> !haz_host_write_ready);

  // A parked read goes back to the slot that counts it
  park_pop_counted_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      park_pop_h |-> (slot_q[read_slot_h].parked != '0));

  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_slot
    hold_blocks_evict_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        slot_q[slot].hold |-> slot_q[slot].no_evict && slot_q[slot].barrier);

    drain_belongs_to_commit_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        slot_q[slot].drain |-> commit_q.valid && commit_q.wait_all &&
        (commit_q.slot == slot_t'(slot)));

    parked_bound_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        slot_q[slot].parked <= parked_t'(READ_TRACKERS));

    reads_under_hold_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        (slot_q[slot].hold || slot_q[slot].drain) |-> !(read_place_h && read_match_h[slot]));
  end

endmodule
