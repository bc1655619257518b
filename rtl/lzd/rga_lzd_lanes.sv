// LZ4 decoder lane preparation
//
// Turns one cycle plan into per-lane byte sources for the gather stage. Literal
// lanes come from the stream RAM copies, one 64-byte window per sequence that
// the scheduler read with the plan, rotated onto the sequence's lanes. A match
// lane whose distance is below 32 points at an earlier lane of the same cycle
// or at the last 32 output bytes, through the (j mod d) table. Longer
// distances read a contiguous range from the recent lines or from the history
// RAM copy of their slot, whose read is issued here.
module rga_lzd_lanes
  import rga_lzd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic job_lanes_clear,
    input logic sched_lanes_valid_sc,
    input lzd_plan_t sched_lanes_plan_sc,
    input byte_t [SLOTS-1:0][WINDOW_BYTES-1:0] stream_lanes_window,
    input logic restart_lanes_load,
    input pos_t restart_lanes_release_pos,
    input logic restart_lanes_restore,
    input logic [RECENT_LINES-1:0][HISTORY_ROW_WIDTH-1:0] restart_lanes_restore_row,
    input logic [SEGMENTS-1:0] stream_seg_end_valid,
    input pos_t [SEGMENTS-1:0] stream_seg_end_pos,
    output logic [BANKS-1:0] lanes_history_read,
    output logic [SLOTS-1:0][BANKS-1:0][HISTORY_ROW_WIDTH-1:0] lanes_history_row,
    output pos_t lanes_stream_release_pos_ln,
    output logic lanes_gather_valid_ln,
    output logic lanes_gather_error_ln,
    output logic lanes_gather_last_ln,
    output pos_t lanes_gather_out_pos_ln,
    output lane_count_t lanes_gather_count_ln,
    output seg_t lanes_gather_line_seg_ln,
    output byte_t [LANES-1:0] lanes_gather_literal_ln,
    output lzd_lane_sel_t [LANES-1:0] lanes_gather_sel_ln,
    output logic [SLOTS-1:0][RECENT_INDEX_WIDTH-1:0] lanes_gather_far_base_ln,
    output logic [SLOTS-1:0][LANES-1:0] lanes_gather_far_recent_ln
);

  lzd_plan_t plan;
  lane_count_t [SLOTS:0] start_lit;
  lane_count_t [SLOTS-1:0] start_match;
  lane_count_t count;
  logic [SLOTS-1:0] short_match;
  byte_t [SLOTS-1:0][LANES-1:0] literal_window;
  byte_t [LANES-1:0] literal;
  lzd_lane_sel_t [LANES-1:0] sel;
  pos_t [SLOTS-1:0] far_base;
  pos_t recent_floor;
  logic [SLOTS-1:0][LANES-1:0] far_recent;
  logic [5:0] line_end_lane;
  seg_t line_seg;
  seg_t [SLOTS-1:0] literal_seg;

  assign plan = sched_lanes_plan_sc;

  // Lane ranges: literals of slot k, then its match
  always_comb begin
    lane_count_t running;
    running = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      start_lit[slot] = running;
      running = running + plan.slot[slot].lit;
      start_match[slot] = running;
      running = running + plan.slot[slot].match;
      short_match[slot] = (plan.slot[slot].offset < length_t'(LANES));
    end
    start_lit[SLOTS] = running;
  end

  assign count = start_lit[SLOTS];

  // Literal lanes, each window placed so that lane i reads its own byte
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_literal
    assign literal_window[slot] = window_rotate(
        stream_lanes_window[slot],
        WINDOW_OFFSET_WIDTH'(plan.slot[slot].literal_pos[WINDOW_OFFSET_WIDTH-1:0] -
                             WINDOW_OFFSET_WIDTH'(start_lit[slot]))
    );
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      literal[lane] = literal_window[0][lane];
      for (int slot = 1; slot < SLOTS; slot++) begin
        if (lane_count_t'(lane) >= start_lit[slot]) begin
          literal[lane] = literal_window[slot][lane];
        end
      end
    end
  end

  // Match lane sources
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      sel[lane] = '0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        if ((lane_count_t'(lane) >= start_match[slot]) && (lane_count_t'(lane) < start_lit[slot+1])) begin
          sel[lane].slot = SLOT_WIDTH'(slot);
          if (short_match[slot]) begin
            sel[lane].source = SOURCE_INDEX;
            sel[lane].index = short_index(lane_count_t'(lane), start_match[slot],
                                          plan.slot[slot].offset[LANE_WIDTH-1:0]);
          end else begin
            sel[lane].source = SOURCE_FAR;
          end
        end
      end
    end
  end

  // Far ranges: lane i copies output byte out_pos + i - offset
  assign recent_floor = {plan.out_pos[POS_WIDTH-1:6], 6'd0} - pos_t'((RECENT_LINES - 1) * rga_pkg::LINE_BYTES);

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      far_base[slot] = plan.out_pos - pos_t'(plan.slot[slot].offset);
      for (int lane = 0; lane < LANES; lane++) begin
        far_recent[slot][lane] =
            in_recent(far_base[slot] + pos_t'(lane), recent_floor, plan.out_pos);
      end
    end
  end

  // History reads, one word per bank and copy. A restart reads one whole
  // line per copy to refill the recent lines.
  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      lanes_history_read[bank] = sched_lanes_valid_sc || restart_lanes_restore;
      for (int slot = 0; slot < SLOTS; slot++) begin
        lanes_history_row[slot][bank] = restart_lanes_restore ? restart_lanes_restore_row[slot] :
            bank_row(far_base[slot][11:2], BANK_WIDTH'(bank));
      end
    end
  end

  // Segment that a line ending in this cycle waits for
  assign line_end_lane = 6'd63 - plan.out_pos[5:0];

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      literal_seg[slot] = seg_of(
        plan.slot[slot].literal_pos + pos_t'(plan.slot[slot].lit) - 1'b1,
        stream_seg_end_valid,
        stream_seg_end_pos
      );
    end
    line_seg = literal_seg[0];
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (lane_count_t'(line_end_lane) >= start_lit[slot]) begin
        line_seg = literal_seg[slot];
      end
      if (lane_count_t'(line_end_lane) >= start_match[slot]) begin
        line_seg = plan.slot[slot].seg;
      end
    end
  end

  // Stage registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lanes_gather_valid_ln <= 1'b0;
      lanes_stream_release_pos_ln <= '0;
    end else if (job_lanes_clear) begin
      lanes_gather_valid_ln <= 1'b0;
      lanes_stream_release_pos_ln <= '0;
    end else if (restart_lanes_load) begin
      lanes_gather_valid_ln <= 1'b0;
      lanes_stream_release_pos_ln <= restart_lanes_release_pos;
    end else begin
      lanes_gather_valid_ln <= sched_lanes_valid_sc;
      if (sched_lanes_valid_sc && !plan.error) begin
        lanes_stream_release_pos_ln <= plan.release_pos;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sched_lanes_valid_sc) begin
      lanes_gather_error_ln <= plan.error;
      lanes_gather_last_ln <= plan.last;
      lanes_gather_out_pos_ln <= plan.out_pos;
      lanes_gather_count_ln <= count;
      lanes_gather_line_seg_ln <= line_seg;
      lanes_gather_literal_ln <= literal;
      lanes_gather_sel_ln <= sel;
      for (int slot = 0; slot < SLOTS; slot++) begin
        lanes_gather_far_base_ln[slot] <= far_base[slot][RECENT_INDEX_WIDTH-1:0];
      end
      lanes_gather_far_recent_ln <= far_recent;
    end
  end

  // Index into {earlier lanes, last 32 bytes}: 32 + start - d + ((lane - start) mod d)
  function automatic logic [LANE_WIDTH:0] short_index(
      input lane_count_t lane, input lane_count_t start, input lane_t distance);
    lane_t step;
    step = lane_t'(lane - start);
    return (LANE_WIDTH + 1)'(7'(LANES) + 7'(start) - 7'(distance) + 7'(MOD_TABLE[distance][step]));
  endfunction

  // The recent lines hold every byte from three lines below the current one
  function automatic logic in_recent(input pos_t position, input pos_t floor_pos,
                                     input pos_t out_pos);
    if (out_pos < pos_t'((RECENT_LINES - 1) * rga_pkg::LINE_BYTES)) begin
      return 1'b1;
    end
    return position >= floor_pos;
  endfunction

  // Banks at or after the range's first word read its row, the rest the next row
  function automatic logic [HISTORY_ROW_WIDTH-1:0] bank_row(
      input logic [HISTORY_ROW_WIDTH+BANK_WIDTH-1:0] word, input logic [BANK_WIDTH-1:0] bank);
    logic [BANK_WIDTH-1:0] first_bank;
    logic [HISTORY_ROW_WIDTH-1:0] row;
    first_bank = word[BANK_WIDTH-1:0];
    row = word[HISTORY_ROW_WIDTH+BANK_WIDTH-1:BANK_WIDTH];
    return (bank >= first_bank) ? row : row + 1'b1;
  endfunction

endmodule
