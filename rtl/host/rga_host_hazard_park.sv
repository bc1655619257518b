// Parked reads of the hazard table. A host read held behind a zero-range
// step or a draining commit of its page leaves the read lane and waits
// here, so the reads behind it keep going. A parked read goes back into the
// lane once its page is no longer held, ahead of the next host read, and a
// write of its page waits until it has been placed.
module rga_host_hazard_park
  import rga_pkg::*;
  import rga_host_pkg::*;
  import rga_host_hazard_pkg::*;
#(
    parameter int unsigned SLOTS = HAZARD_SLOTS
) (
    input  logic           clk,
    input  logic           rst_n,
    // Read lane
    input  logic           lane_park_push_h,
    input  host_read_req_t lane_park_read_h,
    input  slot_t          lane_park_slot_h,
    input  logic           lane_park_pop_h,
    input  logic           lane_park_retry_h,
    output logic           park_lane_room,
    output logic           park_lane_select_q,
    output host_read_req_t park_lane_read,
    // Slot state for the wake-up
    input  page_t          slot_park_page    [SLOTS],
    input  logic           slot_park_held    [SLOTS],
    // Writes of parked pages
    input  page_t          write_park_page,
    output logic           park_write_clash,
    output logic           park_top_busy
);

  localparam int unsigned ENTRY_WIDTH = $clog2(PARK_DEPTH);

  typedef logic [ENTRY_WIDTH-1:0] entry_t;

  logic [PARK_DEPTH-1:0] valid_q;
  host_read_req_t read_q[PARK_DEPTH];
  slot_t slot_q[PARK_DEPTH];
  entry_t pick_q;
  logic [PARK_DEPTH-1:0] awake;
  logic [PARK_DEPTH-1:0] valid_next;
  logic free_found;
  entry_t free_entry;
  logic awake_found;
  entry_t awake_entry;

  // Free entry for a read that is held
  always_comb begin
    free_found = 1'b0;
    free_entry = '0;
    for (int entry = PARK_DEPTH - 1; entry >= 0; entry--) begin
      if (!valid_q[entry]) begin
        free_found = 1'b1;
        free_entry = entry_t'(entry);
      end
    end
  end

  assign park_lane_room = free_found;

  always_comb begin
    valid_next = valid_q;
    if (lane_park_pop_h) begin
      valid_next[pick_q] = 1'b0;
    end
    if (lane_park_push_h) begin
      valid_next[free_entry] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= valid_next;
    end
  end

  // A parked read that went back into the lane and found its page held
  // again keeps the slot it found, which may be a new one for the page
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int entry = 0; entry < PARK_DEPTH; entry++) begin
        read_q[entry] <= '0;
        slot_q[entry] <= '0;
      end
    end else begin
      if (lane_park_push_h) begin
        read_q[free_entry] <= lane_park_read_h;
        slot_q[free_entry] <= lane_park_slot_h;
      end
      if (lane_park_retry_h) begin
        slot_q[pick_q] <= lane_park_slot_h;
      end
    end
  end

  // Wake-up from registers. The lane checks the page again when the read
  // goes back in, so a stale wake-up costs a cycle and nothing else. No
  // read goes back in the cycle after one has, because the pick would
  // still name the entry that just left.
  always_comb begin
    awake_found = 1'b0;
    awake_entry = '0;
    for (int entry = PARK_DEPTH - 1; entry >= 0; entry--) begin
      awake[entry] = valid_q[entry] && !(slot_park_held[slot_q[entry]] &&
          (slot_park_page[slot_q[entry]] == read_q[entry].page));
      if (awake[entry]) begin
        awake_found = 1'b1;
        awake_entry = entry_t'(entry);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_lane_select_q <= 1'b0;
      pick_q <= '0;
    end else begin
      park_lane_select_q <= awake_found && !lane_park_pop_h && !lane_park_retry_h;
      pick_q <= awake_entry;
    end
  end

  assign park_lane_read = read_q[pick_q];

  // Writes of a parked page
  always_comb begin
    park_write_clash = 1'b0;
    for (int entry = 0; entry < PARK_DEPTH; entry++) begin
      if (valid_q[entry] && (read_q[entry].page == write_park_page)) begin
        park_write_clash = 1'b1;
      end
    end
  end

  assign park_top_busy = (valid_q != '0);

endmodule
