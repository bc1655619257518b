// Greedy parser for one token stream (4 KB page or 1 KB chunks). The first
// stage works out, for every lane a carried match could end on, where the
// beat's own matches start and end. The second stage resolves the carried
// match from its extension bits and picks one of those nine layouts, so the
// loop from one beat to the next is a lane search and a select.
module rga_lzc_parse
  import rga_lzc_pkg::*;
#(
    parameter int unsigned BLOCK_BYTES = rga_pkg::PAGE_BYTES
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               pipe_advance,
    input  logic                               beat_valid_s10,
    input  beat_info_t                         beat_info_s10,
    input  cand_t        [          LANES-1:0] cand_s10,
    input  near_hits_t                         near_hits_s9,
    input  logic         [          LANES-1:0] far_hits_s9,
    input  dist_t                              far_dist_s9,
    input  near_hits_t                         near_hits_s10,
    input  logic         [          LANES-1:0] far_hits_s10,
    input  dist_t                              far_dist_s10,
    input  logic                               beat_valid_s11,
    input  beat_info_t                         beat_info_s11,
    output lane_kinds_t                        kinds_s12,
    output match_event_t [EVENTS_PER_BEAT-1:0] events_s12
);

  import rga_pkg::LANE_LITERAL;
  import rga_pkg::LANE_MATCH;
  import rga_pkg::LANE_COVERED;

  localparam int unsigned OFFSET_WIDTH = $clog2(BLOCK_BYTES);
  localparam int unsigned START_LIMIT = BLOCK_BYTES - rga_pkg::LZ4_MFLIMIT;
  localparam int unsigned END_LIMIT = BLOCK_BYTES - rga_pkg::LZ4_LAST_LITERALS;
  localparam int unsigned VARIANTS = LANES + 1;
  localparam int unsigned SPAN_WIDTH = LANE_INDEX_WIDTH + 1;

  typedef enum logic [1:0] {
    CARRY_NONE   = 2'd0,
    CARRY_FIXED  = 2'd1,
    CARRY_EXTEND = 2'd2
  } carry_kind_e;

  // A match that runs on into the next beat
  typedef struct packed {
    carry_kind_e kind;
    logic [SPAN_WIDTH-1:0] covered_lanes;
    len_t rem;
    pos_t start;
    dist_t distance;
    column_t column;
    logic offset;
    logic [LANES-1:0] ext;
  } variant_carry_t;

  // A match of this beat that also ends in it
  typedef struct packed {
    logic  valid;
    logic  offset;
    pos_t  start;
    pos_t  finish;
    dist_t distance;
  } variant_event_t;

  typedef struct packed {
    lane_kinds_t kinds;
    logic [1:0] starts;
    variant_event_t [EVENTS_PER_BEAT-1:0] events;
    variant_carry_t carry;
  } variant_t;

  function automatic logic [SPAN_WIDTH-1:0] first_lane(input logic [LANES-1:0] bits);
    first_lane = SPAN_WIDTH'(LANES);
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (bits[lane]) begin
        first_lane = SPAN_WIDTH'(lane);
      end
    end
  endfunction

  function automatic logic [LANES-1:0] lanes_from(input logic [SPAN_WIDTH:0] lane);
    for (int index = 0; index < LANES; index++) begin
      lanes_from[index] = (SPAN_WIDTH + 1)'(index) >= lane;
    end
  endfunction

  // Lane limits and extension columns
  logic [LANES-1:0] start_ok_s10;
  logic [LANES-1:0][SPAN_WIDTH:0] span_s10;
  logic [LANES-1:0] open_s10;
  logic [LANES-1:0][rga_pkg::MATCH_LEN_WIDTH-1:0] rem_s10;
  logic [LANES-1:0][LANES-1:0] ext_next_s10;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [OFFSET_WIDTH-1:0] offset;
      logic [POS_WIDTH:0] room;
      logic [POS_WIDTH:0] reach;
      offset = OFFSET_WIDTH'({beat_info_s10.beat, LANE_INDEX_WIDTH'(lane)});
      room = (POS_WIDTH + 1)'(END_LIMIT) - (POS_WIDTH + 1)'(offset);
      reach = (room > (POS_WIDTH + 1)'(rga_pkg::MATCH_MAX)) ? (POS_WIDTH + 1)'(rga_pkg::MATCH_MAX)
          : room;
      start_ok_s10[lane] = beat_valid_s10 && (cand_s10[lane].len >= CAND_LEN_WIDTH'(PARSE_MIN_LEN))
          && ((POS_WIDTH + 1)'(offset) <= (POS_WIDTH + 1)'(START_LIMIT));
      open_s10[lane] = (cand_s10[lane].len == CAND_LEN_WIDTH'(LANES)) && (room > (POS_WIDTH + 1)'(LANES));
      span_s10[lane] = ((POS_WIDTH + 1)'(cand_s10[lane].len) > room) ? (SPAN_WIDTH + 1)'(room)
          : (SPAN_WIDTH + 1)'(cand_s10[lane].len);
      rem_s10[lane] = rga_pkg::MATCH_LEN_WIDTH'(reach - (POS_WIDTH + 1)'(LANES - lane));
      for (int next = 0; next < LANES; next++) begin
        logic hit;
        if (cand_s10[lane].column == column_t'(FAR_COLUMN)) begin
          hit = far_hits_s9[next] && (far_dist_s9 == cand_s10[lane].distance);
        end else begin
          hit = near_hits_s9[next][cand_s10[lane].column[COLUMN_WIDTH-2:0]];
        end
        ext_next_s10[lane][next] = (next < lane) || hit;
      end
    end
  end

  // One layout per lane where the beat's own parse may begin
  variant_t [VARIANTS-1:0] variant_s10;

  always_comb begin
    for (int entry = 0; entry < VARIANTS; entry++) begin
      logic [SPAN_WIDTH-1:0] first;
      logic [SPAN_WIDTH:0] first_end;
      logic [SPAN_WIDTH-1:0] second;
      logic [SPAN_WIDTH:0] second_end;
      logic second_ok;
      pos_t base;
      base = {beat_info_s10.beat, LANE_INDEX_WIDTH'(0)};
      variant_s10[entry] = '0;
      first = first_lane(start_ok_s10 & lanes_from((SPAN_WIDTH + 1)'(entry)));
      first_end = (SPAN_WIDTH + 1)'(first) + span_s10[first[LANE_INDEX_WIDTH-1:0]];
      second = first_lane(start_ok_s10 & lanes_from(first_end));
      second_ok = (first < SPAN_WIDTH'(LANES)) && !open_s10[first[LANE_INDEX_WIDTH-1:0]]
          && (first_end < (SPAN_WIDTH + 1)'(LANES)) && (second < SPAN_WIDTH'(LANES));
      second_end = (SPAN_WIDTH + 1)'(second) + span_s10[second[LANE_INDEX_WIDTH-1:0]];

      // Lane kinds
      for (int lane = 0; lane < LANES; lane++) begin
        variant_s10[entry].kinds[lane] = LANE_LITERAL;
        if (first < SPAN_WIDTH'(LANES) && lane == int'(first)) begin
          variant_s10[entry].kinds[lane] = LANE_MATCH;
        end else if (first < SPAN_WIDTH'(LANES) && lane > int'(first)
                     && (open_s10[first[LANE_INDEX_WIDTH-1:0]]
                         || (SPAN_WIDTH + 1)'(lane) < first_end)) begin
          variant_s10[entry].kinds[lane] = LANE_COVERED;
        end else if (second_ok && lane == int'(second)) begin
          variant_s10[entry].kinds[lane] = LANE_MATCH;
        end else if (second_ok && lane > int'(second)) begin
          variant_s10[entry].kinds[lane] = LANE_COVERED;
        end
      end

      // Matches that start and end here, and the one that runs on
      if (first < SPAN_WIDTH'(LANES)) begin
        variant_s10[entry].starts = second_ok ? 2'd2 : 2'd1;
        if (open_s10[first[LANE_INDEX_WIDTH-1:0]]) begin
          variant_s10[entry].carry = '{
              kind: CARRY_EXTEND,
              covered_lanes: '0,
              rem: rem_s10[first[LANE_INDEX_WIDTH-1:0]],
              start: base + pos_t'(first),
              distance: cand_s10[first[LANE_INDEX_WIDTH-1:0]].distance,
              column: cand_s10[first[LANE_INDEX_WIDTH-1:0]].column,
              offset: 1'b0,
              ext: ext_next_s10[first[LANE_INDEX_WIDTH-1:0]]
          };
        end else if (first_end > (SPAN_WIDTH + 1)'(LANES)) begin
          variant_s10[entry].carry = '{
              kind: CARRY_FIXED,
              covered_lanes: SPAN_WIDTH'(first_end - (SPAN_WIDTH + 1)'(LANES)),
              rem: '0,
              start: base + pos_t'(first),
              distance: cand_s10[first[LANE_INDEX_WIDTH-1:0]].distance,
              column: '0,
              offset: 1'b0,
              ext: '0
          };
        end else begin
          variant_s10[entry].events[0] = '{
              valid: 1'b1,
              offset: 1'b0,
              start: base + pos_t'(first),
              finish: base + pos_t'(first_end),
              distance: cand_s10[first[LANE_INDEX_WIDTH-1:0]].distance
          };
        end
      end
      if (second_ok) begin
        if (open_s10[second[LANE_INDEX_WIDTH-1:0]]) begin
          variant_s10[entry].carry = '{
              kind: CARRY_EXTEND,
              covered_lanes: '0,
              rem: rem_s10[second[LANE_INDEX_WIDTH-1:0]],
              start: base + pos_t'(second),
              distance: cand_s10[second[LANE_INDEX_WIDTH-1:0]].distance,
              column: cand_s10[second[LANE_INDEX_WIDTH-1:0]].column,
              offset: 1'b1,
              ext: ext_next_s10[second[LANE_INDEX_WIDTH-1:0]]
          };
        end else if (second_end > (SPAN_WIDTH + 1)'(LANES)) begin
          variant_s10[entry].carry = '{
              kind: CARRY_FIXED,
              covered_lanes: SPAN_WIDTH'(second_end - (SPAN_WIDTH + 1)'(LANES)),
              rem: '0,
              start: base + pos_t'(second),
              distance: cand_s10[second[LANE_INDEX_WIDTH-1:0]].distance,
              column: '0,
              offset: 1'b1,
              ext: '0
          };
        end else begin
          variant_s10[entry].events[1] = '{
              valid: 1'b1,
              offset: 1'b1,
              start: base + pos_t'(second),
              finish: base + pos_t'(second_end),
              distance: cand_s10[second[LANE_INDEX_WIDTH-1:0]].distance
          };
        end
      end
    end
  end

  variant_t [VARIANTS-1:0] variant_s11;

  always_ff @(posedge clk) begin
    if (pipe_advance) begin
      variant_s11 <= variant_s10;
    end
  end

  // Carried match state
  variant_carry_t carry_s11;
  record_index_t carry_index_s11;
  record_index_t seq_base_s11;

  // Extension bits of the carried match for the next beat
  logic [LANES-1:0] ext_again_s11;

  always_comb begin
    for (int next = 0; next < LANES; next++) begin
      if (carry_s11.column == column_t'(FAR_COLUMN)) begin
        ext_again_s11[next] = far_hits_s10[next] && (far_dist_s10 == carry_s11.distance);
      end else begin
        ext_again_s11[next] = near_hits_s10[next][carry_s11.column[COLUMN_WIDTH-2:0]];
      end
    end
  end

  // Resolve the carried match and pick the layout
  logic [LANES-1:0] stop_s11;
  logic [SPAN_WIDTH-1:0] stop_lane_s11;
  logic [SPAN_WIDTH-1:0] end_lane_s11;
  logic [SPAN_WIDTH-1:0] entry_s11;
  logic carried_end_s11;
  logic stay_s11;
  variant_t chosen_s11;
  match_event_t carried_event_s11;
  lane_kinds_t kinds_s11;
  match_event_t [EVENTS_PER_BEAT-1:0] events_s11;
  variant_carry_t carry_next_s11;
  record_index_t carry_index_next_s11;
  pos_t base_s11;
  logic carry_idle_s11;

  assign base_s11 = {beat_info_s11.beat, LANE_INDEX_WIDTH'(0)};
  assign carry_idle_s11 = carry_s11.kind == CARRY_NONE;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      stop_s11[lane] = !carry_s11.ext[lane] || (len_t'(lane) >= carry_s11.rem);
    end
    stop_lane_s11 = first_lane(stop_s11);
    stay_s11 = 1'b0;
    carried_end_s11 = 1'b0;
    end_lane_s11 = '0;
    unique case (carry_s11.kind)
      CARRY_FIXED: begin
        carried_end_s11 = 1'b1;
        end_lane_s11 = carry_s11.covered_lanes;
      end
      CARRY_EXTEND: begin
        end_lane_s11 = stop_lane_s11;
        stay_s11 = (stop_lane_s11 == SPAN_WIDTH'(LANES)) && (carry_s11.rem > len_t'(LANES));
        carried_end_s11 = !stay_s11;
      end
      default: ;
    endcase

    // A lane right after a match that ended on the beat boundary stays a literal,
    // which keeps every beat to two match ends
    entry_s11 = (carried_end_s11 && end_lane_s11 == '0) ? SPAN_WIDTH'(1) : end_lane_s11;
    chosen_s11 = variant_s11[entry_s11];

    carried_event_s11 = '{
        valid: carried_end_s11,
        index: carry_index_s11,
        start: carry_s11.start,
        finish: base_s11 + pos_t'(end_lane_s11),
        distance: carry_s11.distance
    };

    for (int lane = 0; lane < LANES; lane++) begin
      if (SPAN_WIDTH'(lane) < end_lane_s11 || stay_s11) begin
        kinds_s11[lane] = LANE_COVERED;
      end else if (SPAN_WIDTH'(lane) < entry_s11) begin
        kinds_s11[lane] = LANE_LITERAL;
      end else begin
        kinds_s11[lane] = chosen_s11.kinds[lane];
      end
    end

    events_s11 = '0;
    for (int slot = 0; slot < EVENTS_PER_BEAT; slot++) begin
      variant_event_t own;
      own = chosen_s11.events[slot];
      if (own.valid) begin
        events_s11[slot] = '{
            valid: 1'b1,
            index: seq_base_s11 + record_index_t'(own.offset),
            start: own.start,
            finish: own.finish,
            distance: own.distance
        };
      end
    end
    // The carried end goes first; the layout then has at most one own end
    if (carried_end_s11) begin
      events_s11[1] = events_s11[0].valid ? events_s11[0] : events_s11[1];
      events_s11[0] = carried_event_s11;
    end else if (!events_s11[0].valid) begin
      events_s11[0] = events_s11[1];
      events_s11[1] = '0;
    end

    if (stay_s11) begin
      carry_next_s11 = carry_s11;
      carry_next_s11.rem = carry_s11.rem - len_t'(LANES);
      carry_next_s11.ext = ext_again_s11;
      carry_index_next_s11 = carry_index_s11;
    end else begin
      carry_next_s11 = chosen_s11.carry;
      carry_index_next_s11 = seq_base_s11 + record_index_t'(chosen_s11.carry.offset);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry_s11 <= '0;
      carry_index_s11 <= '0;
      seq_base_s11 <= '0;
    end else if (pipe_advance && beat_valid_s11) begin
      carry_s11 <= carry_next_s11;
      carry_index_s11 <= carry_index_next_s11;
      seq_base_s11 <= seq_base_s11 + (stay_s11 ? record_index_t'(0)
          : record_index_t'(chosen_s11.starts));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events_s12 <= '0;
    end else if (pipe_advance) begin
      events_s12 <= beat_valid_s11 ? events_s11 : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_advance) begin
      kinds_s12 <= kinds_s11;
    end
  end

endmodule
