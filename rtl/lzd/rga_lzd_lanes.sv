// LZ4 decoder lane preparation
//
// Turns one cycle plan into per-lane byte sources for the gather stage. Literal
// lanes are read from the stream buffer here. A match lane whose distance is
// below 32 points at an earlier lane of the same cycle or at the last 32 output
// bytes, through the (j mod d) table. Longer distances read a contiguous range
// from the recent lines or the history RAM, whose read is issued here.
module rga_lzd_lanes
  import rga_lzd_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   job_lanes_clear,
    input  logic                                   sched_lanes_valid_sc,
    input  lzd_plan_t                              sched_lanes_plan_sc,
    input  logic          [    STREAM_BYTES*8-1:0] stream_data,
    input  logic          [          SEGMENTS-1:0] stream_seg_end_valid,
    input  pos_t          [          SEGMENTS-1:0] stream_seg_end_pos,
    output logic          [             BANKS-1:0] lanes_history_read,
    output logic          [ HISTORY_ROW_WIDTH-1:0] lanes_history_row_a         [BANKS],
    output logic          [ HISTORY_ROW_WIDTH-1:0] lanes_history_row_b         [BANKS],
    output pos_t                                   lanes_stream_release_pos_ln,
    output logic                                   lanes_gather_valid_ln,
    output logic                                   lanes_gather_error_ln,
    output logic                                   lanes_gather_last_ln,
    output pos_t                                   lanes_gather_out_pos_ln,
    output lane_count_t                            lanes_gather_count_ln,
    output seg_t                                   lanes_gather_line_seg_ln,
    output byte_t         [             LANES-1:0] lanes_gather_literal_ln,
    output lzd_lane_sel_t [             LANES-1:0] lanes_gather_first_sel_ln,
    output lzd_lane_sel_t [             LANES-1:0] lanes_gather_second_sel_ln,
    output logic          [RECENT_INDEX_WIDTH-1:0] lanes_gather_far_base_a_ln,
    output logic          [RECENT_INDEX_WIDTH-1:0] lanes_gather_far_base_b_ln,
    output logic          [             LANES-1:0] lanes_gather_far_recent_a_ln,
    output logic          [             LANES-1:0] lanes_gather_far_recent_b_ln
);

  localparam int unsigned LANE_SPAN = LANES;

  lzd_plan_t plan;
  byte_t [LANES-1:0] literal_a;
  byte_t [LANES-1:0] literal_b;
  byte_t [LANES-1:0] literal;
  lane_count_t start_match_a;
  lane_count_t start_lit_b;
  lane_count_t start_match_b;
  lane_count_t count;
  lzd_lane_sel_t [LANES-1:0] first_sel;
  lzd_lane_sel_t [LANES-1:0] second_sel;
  pos_t far_base_a;
  pos_t far_base_b;
  pos_t recent_floor;
  logic [LANES-1:0] far_recent_a;
  logic [LANES-1:0] far_recent_b;
  logic short_a;
  logic short_b;
  logic [5:0] line_offset;
  logic [5:0] line_end_lane;
  seg_t line_seg;
  seg_t literal_seg_a;
  seg_t literal_seg_b;

  assign plan = sched_lanes_plan_sc;
  assign start_match_a = plan.lit_a;
  assign start_lit_b = plan.lit_a + plan.match_a;
  assign start_match_b = start_lit_b + plan.lit_b;
  assign count = start_match_b + plan.match_b;
  assign short_a = (plan.offset_a < length_t'(LANE_SPAN));
  assign short_b = (plan.offset_b < length_t'(LANE_SPAN));

  // Literal lanes
  assign literal_a = stream_window(stream_data, plan.literal_pos_a[STREAM_INDEX_WIDTH-1:0]);
  assign literal_b = stream_window(
      stream_data, STREAM_INDEX_WIDTH'(plan.literal_pos_b - pos_t'(start_lit_b))
  );

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      literal[lane] = (lane_count_t'(lane) < start_lit_b) ? literal_a[lane] : literal_b[lane];
    end
  end

  // Lane sources for the two gather passes
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      first_sel[lane]  = '0;
      second_sel[lane] = '0;
      if ((lane_count_t'(lane) >= start_match_a) && (lane_count_t'(lane) < start_lit_b)) begin
        if (short_a) begin
          first_sel[lane].source = SOURCE_INDEX;
          first_sel[lane].index =
              short_index(lane_count_t'(lane), start_match_a, plan.offset_a[LANE_WIDTH-1:0]);
        end else begin
          first_sel[lane].source = SOURCE_FAR;
        end
      end
      if ((lane_count_t'(lane) >= start_match_b) && (lane_count_t'(lane) < count)) begin
        if (short_b) begin
          second_sel[lane].source = SOURCE_INDEX;
          second_sel[lane].index =
              short_index(lane_count_t'(lane), start_match_b, plan.offset_b[LANE_WIDTH-1:0]);
        end else begin
          second_sel[lane].source = SOURCE_FAR;
        end
      end
    end
  end

  // Far ranges: lane i copies output byte out_pos + i - offset
  assign far_base_a = plan.out_pos - pos_t'(plan.offset_a);
  assign far_base_b = plan.out_pos - pos_t'(plan.offset_b);
  assign recent_floor = {plan.out_pos[POS_WIDTH-1:6], 6'd0} - pos_t'((RECENT_LINES - 1) * rga_pkg::LINE_BYTES);

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      far_recent_a[lane] = in_recent(far_base_a + pos_t'(lane), recent_floor, plan.out_pos);
      far_recent_b[lane] = in_recent(far_base_b + pos_t'(lane), recent_floor, plan.out_pos);
    end
  end

  // History reads, one word per bank
  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      lanes_history_read[bank]  = sched_lanes_valid_sc;
      lanes_history_row_a[bank] = bank_row(far_base_a[11:2], BANK_WIDTH'(bank));
      lanes_history_row_b[bank] = bank_row(far_base_b[11:2], BANK_WIDTH'(bank));
    end
  end

  // Segment that a line ending in this cycle waits for
  assign line_offset = plan.out_pos[5:0];
  assign line_end_lane = 6'd63 - line_offset;
  assign literal_seg_a = seg_of(
      plan.literal_pos_a + pos_t'(plan.lit_a) - 1'b1, stream_seg_end_valid, stream_seg_end_pos
  );
  assign literal_seg_b = seg_of(
      plan.literal_pos_b + pos_t'(plan.lit_b) - 1'b1, stream_seg_end_valid, stream_seg_end_pos
  );

  always_comb begin
    if (lane_count_t'(line_end_lane) < start_match_a) begin
      line_seg = literal_seg_a;
    end else if (lane_count_t'(line_end_lane) < start_lit_b) begin
      line_seg = plan.seg_a;
    end else if (lane_count_t'(line_end_lane) < start_match_b) begin
      line_seg = literal_seg_b;
    end else begin
      line_seg = plan.seg_b;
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
      lanes_gather_first_sel_ln <= first_sel;
      lanes_gather_second_sel_ln <= second_sel;
      lanes_gather_far_base_a_ln <= far_base_a[RECENT_INDEX_WIDTH-1:0];
      lanes_gather_far_base_b_ln <= far_base_b[RECENT_INDEX_WIDTH-1:0];
      lanes_gather_far_recent_a_ln <= far_recent_a;
      lanes_gather_far_recent_b_ln <= far_recent_b;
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
