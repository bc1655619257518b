// Parked reads of the hazard table. A read held behind a zero-range step or
// a draining commit of its page leaves the read lane and joins a list kept
// for its page slot, so the reads behind it keep going. Lists are linked
// through two RAMs indexed by read tag, which gives room for every read tag
// at once. Once a slot's page is no longer held, its reads go back into the
// lane one at a time, ahead of the next host read.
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
    input  line_t          lane_park_line_h,
    input  read_tag_t      lane_park_tag_h,
    input  slot_t          lane_park_slot_h,
    input  logic           lane_park_leave_h,
    output logic           park_lane_select_q,
    output host_read_req_t park_lane_read,
    // Slot state for the wake-up
    input  page_t          slot_park_page    [SLOTS],
    input  logic           slot_park_held    [SLOTS],
    output logic           park_top_busy
);

  localparam int unsigned PICK_WIDTH = 1 << $clog2(SLOTS);

  // List heads and tails by slot
  logic [SLOTS-1:0] listed_q;
  read_tag_t head_q[SLOTS];
  read_tag_t tail_q[SLOTS];

  // Wake-up
  logic [SLOTS-1:0] ready;
  logic wake_found;
  slot_t wake_slot;
  logic wake;
  logic advance_q;
  slot_t advance_slot_q;
  read_tag_t advance_tag_q;
  page_t lane_page_q;
  logic advance_single;
  logic push_same_slot;

  // Tag-indexed line and link RAMs
  logic line_write;
  read_tag_t line_write_addr;
  line_t line_rdata;
  logic next_write;
  read_tag_t next_write_addr;
  read_tag_t next_rdata;

  // Lowest slot whose page is released and has parked reads
  function automatic slot_t pick_lowest(input logic [SLOTS-1:0] candidates);
    logic [PICK_WIDTH-1:0] valid;
    slot_t index[PICK_WIDTH];
    for (int slot = 0; slot < PICK_WIDTH; slot++) begin
      valid[slot] = (slot < SLOTS) && candidates[slot%SLOTS];
      index[slot] = slot_t'(slot);
    end
    for (int width = PICK_WIDTH; width > 1; width = width / 2) begin
      for (int pair = 0; pair < width / 2; pair++) begin
        index[pair] = valid[2*pair] ? index[2*pair] : index[2*pair+1];
        valid[pair] = valid[2*pair] || valid[2*pair+1];
      end
    end
    return index[0];
  endfunction

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      ready[slot] = listed_q[slot] && !slot_park_held[slot];
    end
  end

  assign wake_found = (ready != '0);
  assign wake_slot = pick_lowest(ready);

  // A slot is picked only while the lane holds no parked read, so the list
  // of the last pick has taken its new head before the next pick. The cycle
  // after a parked read leaves the lane belongs to the host.
  assign wake = wake_found && !park_lane_select_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_lane_select_q <= 1'b0;
      advance_q <= 1'b0;
      advance_slot_q <= '0;
      advance_tag_q <= '0;
      lane_page_q <= '0;
    end else begin
      park_lane_select_q <= wake || (park_lane_select_q && !lane_park_leave_h);
      advance_q <= wake;
      if (wake) begin
        advance_slot_q <= wake_slot;
        advance_tag_q <= head_q[wake_slot];
        lane_page_q <= slot_park_page[wake_slot];
      end
    end
  end

  assign park_lane_read.page = lane_page_q;
  assign park_lane_read.line = line_rdata;
  assign park_lane_read.tag = advance_tag_q;

  // List updates
  // The head moves on in the cycle after the pick, when the link RAM has
  // returned it. A held read may join the same slot in that cycle, because
  // the slot can be held again by then (or the read itself goes back).
  assign advance_single = (tail_q[advance_slot_q] == advance_tag_q);
  assign push_same_slot = lane_park_push_h && (lane_park_slot_h == advance_slot_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      listed_q <= '0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        head_q[slot] <= '0;
        tail_q[slot] <= '0;
      end
    end else begin
      if (lane_park_push_h) begin
        tail_q[lane_park_slot_h] <= lane_park_tag_h;
        if (!listed_q[lane_park_slot_h]) begin
          head_q[lane_park_slot_h]   <= lane_park_tag_h;
          listed_q[lane_park_slot_h] <= 1'b1;
        end
      end
      if (advance_q) begin
        if (!advance_single) begin
          head_q[advance_slot_q] <= next_rdata;
        end else if (push_same_slot) begin
          head_q[advance_slot_q] <= lane_park_tag_h;
        end else begin
          listed_q[advance_slot_q] <= 1'b0;
        end
      end
    end
  end

  assign line_write = lane_park_push_h;
  assign line_write_addr = lane_park_tag_h;
  assign next_write = lane_park_push_h && listed_q[lane_park_slot_h];
  assign next_write_addr = tail_q[lane_park_slot_h];

  rga_ram_1r1w #(
      .DEPTH(READ_TRACKERS),
      .WIDTH($bits(line_t))
  ) line_ram (
      .clk           (clk),
      .ram_read      (wake),
      .ram_read_addr (head_q[wake_slot]),
      .ram_rdata     (line_rdata),
      .ram_write     (line_write),
      .ram_write_addr(line_write_addr),
      .ram_wdata     (lane_park_line_h)
  );

  rga_ram_1r1w #(
      .DEPTH(READ_TRACKERS),
      .WIDTH($bits(read_tag_t))
  ) next_ram (
      .clk           (clk),
      .ram_read      (wake),
      .ram_read_addr (head_q[wake_slot]),
      .ram_rdata     (next_rdata),
      .ram_write     (next_write),
      .ram_write_addr(next_write_addr),
      .ram_wdata     (lane_park_tag_h)
  );

  assign park_top_busy = (listed_q != '0) || park_lane_select_q;

endmodule
