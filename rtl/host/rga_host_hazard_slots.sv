// Page slots of the hazard table and their next state. A slot is taken by
// a read or op of a new page, counts the reads and scrub steps of its page
// that have not resolved, in two generations, and keeps the flags that the
// op lane and the engines set and clear. The read lane's placement settles
// last in the cycle, so the counts are formed ahead of it for none, one and
// two placements and the placements only select among them.
module rga_host_hazard_slots
  import rga_pkg::*;
  import rga_host_hazard_pkg::*;
#(
    parameter int unsigned SLOTS = HAZARD_SLOTS
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic             [SLOTS-1:0] slot_live,
    // Read lane
    input  logic                         lane_slot_read_new_h,
    input  logic             [SLOTS-1:0] lane_slot_read_free_h,
    input  page_t                        lane_slot_read_page_h,
    input  logic                         lane_slot_read_place_h,
    input  logic             [SLOTS-1:0] lane_slot_read_take_h,
    input  logic             [SLOTS-1:0] lane_slot_read_match_h,
    input  logic                         lane_slot_park_push_h,
    input  logic                         lane_slot_park_pop_h,
    // Op lane and engines
    input  logic                         lane_slot_op_alloc_h,
    input  logic             [SLOTS-1:0] lane_slot_op_take_h,
    input  page_t                        lane_slot_op_page_h,
    input  logic                         lane_slot_op_generation_h,
    input  logic                         lane_slot_scrub_place_h,
    input  logic                         lane_slot_update_valid_h,
    input  logic             [SLOTS-1:0] lane_slot_update_select_h,
    input  haz_slot_change_t             lane_slot_change_h,
    input  logic                         release_slot_clear,
    input  slot_t                        release_slot,
    input  logic                         engine_slot_poison_release_h,
    input  slot_t                        engine_slot_poison_slot,
    // Resolutions
    input  logic                         reader_slot_done_valid_b,
    input  slot_t                        reader_slot_done_b,
    input  logic                         reader_slot_done_generation_b,
    input  logic                         reader_slot_done_valid_m,
    input  slot_t                        reader_slot_done_m,
    input  logic                         reader_slot_done_generation_m,
    output haz_slot_t                    slot_lane_state              [SLOTS]
);

  haz_slot_t slot_q[SLOTS];
  haz_slot_t slot_next[SLOTS];
  logic [SLOTS-1:0] count_generation;
  logic [SLOTS-1:0] read_count;
  logic [SLOTS-1:0] scrub_count;
  unresolved_t [GENERATIONS-1:0] count_base[SLOTS];
  unresolved_t [GENERATIONS-1:0] count_one[SLOTS];
  unresolved_t [GENERATIONS-1:0] count_two[SLOTS];
  unresolved_t [GENERATIONS-1:0] count_next[SLOTS];

  assign slot_lane_state = slot_q;

  // Unresolved counts
  // A placement that takes a free slot counts in generation 0, and the
  // counts of a free slot are zero, so the slot's own registers serve both
  // cases and the allocation select stays off the count.
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      count_generation[slot] = slot_live[slot] && slot_q[slot].generation;
      read_count[slot] = lane_slot_read_place_h && lane_slot_read_take_h[slot];
      scrub_count[slot] = lane_slot_scrub_place_h && lane_slot_op_take_h[slot];
      for (int generation = 0; generation < GENERATIONS; generation++) begin
        count_base[slot][generation] = slot_q[slot].unresolved[generation] -
            unresolved_t'(reader_slot_done_valid_b && (reader_slot_done_b == slot_t'(slot)) &&
                          (reader_slot_done_generation_b == generation[0])) -
            unresolved_t'(reader_slot_done_valid_m && (reader_slot_done_m == slot_t'(slot)) &&
                          (reader_slot_done_generation_m == generation[0]));
        count_one[slot][generation] = count_base[slot][generation] + unresolved_t'(1);
        count_two[slot][generation] = count_base[slot][generation] + unresolved_t'(2);
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int generation = 0; generation < GENERATIONS; generation++) begin
        if (count_generation[slot] != generation[0]) begin
          count_next[slot][generation] = count_base[slot][generation];
        end else if (read_count[slot] && scrub_count[slot]) begin
          count_next[slot][generation] = count_two[slot][generation];
        end else if (read_count[slot] || scrub_count[slot]) begin
          count_next[slot][generation] = count_one[slot][generation];
        end else begin
          count_next[slot][generation] = count_base[slot][generation];
        end
      end
    end
  end

  // Slot next state
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_next[slot] = slot_q[slot];
      if (lane_slot_read_new_h && lane_slot_read_free_h[slot]) begin
        slot_next[slot] = '0;
        slot_next[slot].page = lane_slot_read_page_h;
      end else if (lane_slot_op_alloc_h && lane_slot_op_take_h[slot]) begin
        slot_next[slot] = '0;
        slot_next[slot].page = lane_slot_op_page_h;
      end

      slot_next[slot].unresolved = count_next[slot];

      // A slot with parked reads is live and never taken by a new page, and
      // a push or pop always hits its slot, so the count is taken from the
      // register and the one-hot match, with the late selects last
      if (lane_slot_park_push_h && lane_slot_read_match_h[slot]) begin
        slot_next[slot].parked = slot_q[slot].parked + 1'b1;
      end else if (lane_slot_park_pop_h && lane_slot_read_match_h[slot]) begin
        slot_next[slot].parked = slot_q[slot].parked - 1'b1;
      end else begin
        slot_next[slot].parked = slot_q[slot].parked;
      end

      if (release_slot_clear && (release_slot == slot_t'(slot))) begin
        slot_next[slot].no_evict = 1'b0;
      end

      if (lane_slot_update_valid_h && lane_slot_update_select_h[slot]) begin
        if (lane_slot_change_h.set_evict) begin
          slot_next[slot].evict = 1'b1;
        end
        if (lane_slot_change_h.clear_evict) begin
          slot_next[slot].evict = 1'b0;
          slot_next[slot].drain = 1'b0;
        end
        if (lane_slot_change_h.set_drain) begin
          slot_next[slot].drain = 1'b1;
        end
        if (lane_slot_change_h.flip) begin
          slot_next[slot].generation = !lane_slot_op_generation_h;
          slot_next[slot].barrier = 1'b1;
        end
        if (lane_slot_change_h.clear_barrier) begin
          slot_next[slot].barrier = 1'b0;
        end
        if (lane_slot_change_h.set_hold) begin
          slot_next[slot].hold = 1'b1;
        end
        if (lane_slot_change_h.clear_hold) begin
          slot_next[slot].hold = 1'b0;
        end
        if (lane_slot_change_h.set_no_evict) begin
          slot_next[slot].no_evict = 1'b1;
        end
      end

      // A poison request keeps its page's barrier and eviction stop until
      // its map result, so no zero-range step or eviction of the page comes
      // between the request and a conversion. Nothing else can set either
      // bit of that slot meanwhile.
      if (engine_slot_poison_release_h && (engine_slot_poison_slot == slot_t'(slot))) begin
        slot_next[slot].barrier  = 1'b0;
        slot_next[slot].no_evict = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        slot_q[slot] <= '0;
      end
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        slot_q[slot] <= slot_next[slot];
      end
    end
  end

endmodule
