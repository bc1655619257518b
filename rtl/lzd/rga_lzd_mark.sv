// LZ4 decoder token marker
//
// Walks the token chain one 64-byte stream window per cycle, ahead of the
// parser, and keeps one mark bit per stream buffer position where a token
// starts. A table stage follows the token chain through each 8-byte group of
// the window and composes the group chains, in three levels, into where the
// walk leaves the window from every entry offset, so the walk itself only
// registers table[entry]. The marks of the walked window follow from the entry
// and the table's partial compositions in the same cycle. The stream buffer
// summarizes only the window that the table stage will read, which we name a
// cycle ahead from the walk's next state.
module rga_lzd_mark
  import rga_lzd_pkg::*;
(
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic                                                job_mark_clear,
    input  lzd_head_t [     WINDOW_BYTES-1:0]                   stream_mark_head,
    input  pos_t                                                stream_write_pos,
    input  logic                                                stream_total_known,
    input  pos_t                                                stream_total_pos,
    input  window_t                                             pick_mark_window,
    input  logic                                                parse_mark_flush,
    input  logic                                                parse_mark_resume,
    input  pos_t                                                parse_mark_resume_pos,
    output logic      [WINDOW_SLOT_WIDTH-1:0]                   mark_stream_slot,
    output logic      [          WINDOWS-1:0][WINDOW_BYTES-1:0] mark_pick_marks_mk,
    output pos_t                                                mark_pick_limit_mk
);

  localparam int unsigned PAIR_BYTES = 2 * GROUP_BYTES;
  localparam int unsigned PAIR_INDEX_WIDTH = $clog2(PAIR_BYTES);
  localparam int unsigned QUAD_BYTES = 4 * GROUP_BYTES;
  localparam int unsigned QUAD_INDEX_WIDTH = $clog2(QUAD_BYTES);

  // Walk state
  window_t window_mk;
  reach_t entry_mk;
  logic visited_mk;
  logic halted_mk;

  // Table of one window, built from the stream buffer a cycle before the walk
  // uses it
  logic table_valid_tb;
  logic ready_tb;
  lzd_walk_t [WINDOW_BYTES-1:0] group_walk_tb;
  logic [WINDOW_BYTES-1:0][GROUP_BYTES-1:0] group_marks_tb;
  lzd_walk_t [PAIR_BYTES-1:0] low_pair_walk_tb;
  lzd_walk_t [QUAD_BYTES-1:0] low_quad_walk_tb;
  lzd_walk_t [PAIR_BYTES-1:0] third_pair_walk_tb;
  lzd_walk_t [WINDOW_BYTES-1:0] window_walk_tb;

  logic [WINDOW_SLOT_WIDTH-1:0] window_slot;
  pos_t window_start;
  logic table_same_tb;
  logic table_match;
  logic ahead_mk;
  logic window_step;
  lzd_walk_t exit_walk;

  assign window_slot  = window_mk[WINDOW_SLOT_WIDTH-1:0];
  assign window_start = {window_mk, WINDOW_OFFSET_WIDTH'(0)};
  assign table_match  = table_valid_tb && table_same_tb;

  // A window is walked as soon as its first byte is in, and never more than
  // six windows ahead of the parser, so that its mark slot is free. Both
  // tests come from registers, because they sit in front of the table
  // select. The distance is taken a cycle early against the walk's next
  // window, and the cursor only moves on, so the registered bound is never
  // looser than the live one.
  assign window_step  = table_match && ready_tb && !halted_mk && ahead_mk;

  // Table target
  // We assume that a step leaves the window. A step that holds or halts
  // leaves the next window's table behind, which costs one cycle.
  window_t target_window;
  pos_t target_start;
  pos_t target_written;
  logic target_ready;
  lzd_head_t [WINDOW_BYTES-1:0] target_head;

  assign target_window = window_step ? window_mk + 1'b1 : window_mk;
  assign target_start = {target_window, WINDOW_OFFSET_WIDTH'(0)};
  assign target_written = stream_write_pos - target_start;
  assign target_head = stream_mark_head;
  assign target_ready = stream_total_known ? (target_start < stream_total_pos) :
      (stream_write_pos > target_start);

  // Header bytes in and positions inside the stream
  logic [WINDOW_BYTES-1:0] header_in;
  logic [WINDOW_BYTES-1:0] total_keep;

  always_comb begin
    for (int offset = 0; offset < WINDOW_BYTES; offset++) begin
      header_in[offset] = stream_total_known || ((pos_t'(offset) < target_written) &&
          (!target_head[offset].literal_ext || (pos_t'(offset + 1) < target_written)));
      total_keep[offset] = !stream_total_known ||
          (target_start + pos_t'(offset) < stream_total_pos);
    end
  end

  // Token steps. A literal length with more than one extension byte stops
  // the chain after its token, until the parser names the next one.
  lzd_walk_t [WINDOW_BYTES-1:0] token_step;

  always_comb begin
    for (int offset = 0; offset < WINDOW_BYTES; offset++) begin
      if (target_head[offset].multi_ext) begin
        token_step[offset] = '{kind: WALK_HALT, reach: reach_t'(offset + 1)};
      end else begin
        token_step[offset] = '{
            kind: WALK_ON,
            reach: reach_t'(offset) + reach_t'(target_head[offset].hop)
        };
      end
    end
  end

  // Group chains. A sequence takes at least three bytes, so at most three
  // tokens start in one group and the third always leaves it. A chain that
  // meets a token whose header is not in holds there, and keeps only the
  // marks before it.
  lzd_walk_t [WINDOW_BYTES-1:0] group_walk;
  logic [WINDOW_BYTES-1:0][GROUP_BYTES-1:0] group_marks;

  always_comb begin
    for (int offset = 0; offset < WINDOW_BYTES; offset++) begin
      int group_base;
      lzd_walk_t step;
      logic [GROUP_BYTES-1:0] chain;
      logic [GROUP_BYTES-1:0] group_in;
      logic [GROUP_BYTES-1:0] missing;
      logic [GROUP_BYTES-1:0] from_missing;
      logic [GROUP_OFFSET_WIDTH-1:0] hold_offset;

      group_base = (offset / GROUP_BYTES) * GROUP_BYTES;
      chain = '0;
      chain[offset%GROUP_BYTES] = 1'b1;
      step = token_step[offset];
      for (int hop = 0; hop < 2; hop++) begin
        if (walk_in(step, group_base, GROUP_BYTES)) begin
          chain[step.reach[GROUP_OFFSET_WIDTH-1:0]] = 1'b1;
          step = token_step[group_base+int'(step.reach[GROUP_OFFSET_WIDTH-1:0])];
        end
      end

      group_in = header_in[group_base+:GROUP_BYTES];
      missing = chain & ~group_in;
      from_missing = '0;
      hold_offset = '0;
      for (int bit_index = 0; bit_index < GROUP_BYTES; bit_index++) begin
        from_missing[bit_index] = missing[bit_index] ||
            ((bit_index > 0) && from_missing[(bit_index+GROUP_BYTES-1)%GROUP_BYTES]);
        if (missing[bit_index] && ((bit_index == 0) ||
                                   !from_missing[(bit_index+GROUP_BYTES-1)%GROUP_BYTES])) begin
          hold_offset = GROUP_OFFSET_WIDTH'(bit_index);
        end
      end

      group_marks[offset] = chain & ~from_missing & total_keep[group_base+:GROUP_BYTES];
      if (|missing) begin
        group_walk[offset] = '{
            kind: WALK_HOLD,
            reach: reach_t'(group_base) + reach_t'(hold_offset)
        };
      end else begin
        group_walk[offset] = step;
      end
    end
  end

  // Pairs, quads and the window, each composed from its two halves
  lzd_walk_t [GROUPS/2-1:0][PAIR_BYTES-1:0] pair_walk;
  lzd_walk_t [GROUPS/4-1:0][QUAD_BYTES-1:0] quad_walk;
  lzd_walk_t [WINDOW_BYTES-1:0] window_walk;

  always_comb begin
    for (int pair = 0; pair < GROUPS / 2; pair++) begin
      for (int index = 0; index < PAIR_BYTES; index++) begin
        lzd_walk_t left;
        left = group_walk[pair*PAIR_BYTES+index];
        if ((index < GROUP_BYTES) && walk_in(
                left, pair * PAIR_BYTES + GROUP_BYTES, GROUP_BYTES
            )) begin
          pair_walk[pair][index] =
              group_walk[pair*PAIR_BYTES+GROUP_BYTES+int'(left.reach[GROUP_OFFSET_WIDTH-1:0])];
        end else begin
          pair_walk[pair][index] = left;
        end
      end
    end
  end

  always_comb begin
    for (int quad = 0; quad < GROUPS / 4; quad++) begin
      for (int index = 0; index < QUAD_BYTES; index++) begin
        lzd_walk_t left;
        left = pair_walk[2*quad+index/PAIR_BYTES][index%PAIR_BYTES];
        if ((index < PAIR_BYTES) && walk_in(left, quad * QUAD_BYTES + PAIR_BYTES, PAIR_BYTES)) begin
          quad_walk[quad][index] = pair_walk[2*quad+1][left.reach[PAIR_INDEX_WIDTH-1:0]];
        end else begin
          quad_walk[quad][index] = left;
        end
      end
    end
  end

  always_comb begin
    for (int index = 0; index < WINDOW_BYTES; index++) begin
      lzd_walk_t left;
      left = quad_walk[index/QUAD_BYTES][index%QUAD_BYTES];
      if ((index < QUAD_BYTES) && walk_in(left, QUAD_BYTES, QUAD_BYTES)) begin
        window_walk[index] = quad_walk[1][left.reach[QUAD_INDEX_WIDTH-1:0]];
      end else begin
        window_walk[index] = left;
      end
    end
  end

  // Next state of the walk step's terms, which also names the window whose
  // summaries the table stage reads in the next cycle
  logic table_valid_next;
  logic table_same_next;
  logic ahead_next;
  window_t window_next;
  logic halted_next;
  logic step_next;

  assign table_valid_next = !job_mark_clear && !parse_mark_resume;
  assign table_same_next = !window_step || (!parse_mark_flush && (exit_walk.kind == WALK_ON));
  assign ahead_next = job_mark_clear || parse_mark_resume ||
      (window_t'(window_mk + 1'b1 - pick_mark_window) < window_t'(WINDOWS - 1));

  always_comb begin
    window_next = window_mk;
    halted_next = halted_mk;
    if (job_mark_clear) begin
      window_next = '0;
      halted_next = 1'b0;
    end else if (parse_mark_resume) begin
      window_next = parse_mark_resume_pos[POS_WIDTH-1:WINDOW_OFFSET_WIDTH];
      halted_next = 1'b0;
    end else if (parse_mark_flush) begin
      halted_next = 1'b1;
    end else if (window_step) begin
      if (exit_walk.kind == WALK_HALT) begin
        halted_next = 1'b1;
      end else if (exit_walk.kind != WALK_HOLD) begin
        window_next = window_mk + 1'b1;
      end
    end
  end

  assign step_next = table_valid_next && table_same_next && target_ready && !halted_next &&
      ahead_next;
  assign mark_stream_slot = WINDOW_SLOT_WIDTH'(step_next ? window_next + 1'b1 : window_next);

  // The walk state is reset, so the table's data needs none
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_valid_tb <= 1'b0;
      table_same_tb <= 1'b0;
      ready_tb <= 1'b0;
      ahead_mk <= 1'b0;
    end else begin
      table_valid_tb <= table_valid_next;
      table_same_tb <= table_same_next;
      ready_tb <= target_ready;
      ahead_mk <= ahead_next;
    end
  end

  always_ff @(posedge clk) begin
    group_walk_tb <= group_walk;
    group_marks_tb <= group_marks;
    low_pair_walk_tb <= pair_walk[0];
    low_quad_walk_tb <= quad_walk[0];
    third_pair_walk_tb <= pair_walk[2];
    window_walk_tb <= window_walk;
  end

  // Walk step: the only loop is this select
  lzd_walk_t entry_walk;

  assign entry_walk = '{kind: WALK_ON, reach: entry_mk};
  assign exit_walk = (entry_mk < reach_t'(WINDOW_BYTES)) ?
      window_walk_tb[entry_mk[WINDOW_OFFSET_WIDTH-1:0]] : entry_walk;

  // Where the walk enters each group. Even groups come from the entry through
  // the pair and quad tables, odd groups one group step later.
  lzd_walk_t [GROUPS/2-1:0] even_entry;
  lzd_walk_t [GROUPS/2-1:0] odd_entry;
  lzd_walk_t [GROUPS-1:0] group_entry;

  logic [PAIR_INDEX_WIDTH-1:0] low_pair_index;
  logic [QUAD_INDEX_WIDTH-1:0] low_quad_index;
  logic [PAIR_INDEX_WIDTH-1:0] third_pair_index;

  assign low_pair_index = entry_mk[PAIR_INDEX_WIDTH-1:0];
  assign low_quad_index = entry_mk[QUAD_INDEX_WIDTH-1:0];
  assign third_pair_index = even_entry[2].reach[PAIR_INDEX_WIDTH-1:0];

  assign even_entry[0] = entry_walk;
  assign even_entry[1] = walk_in(
      entry_walk, 0, PAIR_BYTES
  ) ? low_pair_walk_tb[low_pair_index] : entry_walk;
  assign even_entry[2] = walk_in(
      entry_walk, 0, QUAD_BYTES
  ) ? low_quad_walk_tb[low_quad_index] : entry_walk;
  assign even_entry[3] = walk_in(
      even_entry[2], QUAD_BYTES, PAIR_BYTES
  ) ? third_pair_walk_tb[third_pair_index] : even_entry[2];

  for (genvar pair = 0; pair < GROUPS / 2; pair++) begin : g_odd_entry
    logic [WINDOW_OFFSET_WIDTH-1:0] group_index;

    assign group_index = even_entry[pair].reach[WINDOW_OFFSET_WIDTH-1:0];
    assign odd_entry[pair] = walk_in(
        even_entry[pair], pair * PAIR_BYTES, GROUP_BYTES
    ) ? group_walk_tb[group_index] : even_entry[pair];
    assign group_entry[2*pair] = even_entry[pair];
    assign group_entry[2*pair+1] = odd_entry[pair];
  end

  logic [WINDOW_BYTES-1:0] chain_marks;

  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      if (walk_in(group_entry[group], group * GROUP_BYTES, GROUP_BYTES)) begin
        chain_marks[group*GROUP_BYTES+:GROUP_BYTES] =
            group_marks_tb[group_entry[group].reach[WINDOW_OFFSET_WIDTH-1:0]];
      end else begin
        chain_marks[group*GROUP_BYTES+:GROUP_BYTES] = '0;
      end
    end
  end

  // Positions before the entry keep the marks of an earlier visit
  logic [WINDOW_BYTES-1:0] window_marks;

  always_comb begin
    for (int offset = 0; offset < WINDOW_BYTES; offset++) begin
      if (reach_t'(offset) >= entry_mk) begin
        window_marks[offset] = chain_marks[offset];
      end else begin
        window_marks[offset] = visited_mk && mark_pick_marks_mk[window_slot][offset];
      end
    end
  end

  // Mark bits. Every set bit is a final token mark that the pick has not
  // passed, so the pick needs no compare against the walk's progress. A
  // window's bits are cleared a cycle after the cursor leaves it, and all of
  // them when the chain restarts.
  window_t cursor_window_mk;
  logic restarted_mk;
  window_t cursor_step;
  logic [WINDOWS-1:0] release_slot;

  assign cursor_step = pick_mark_window - cursor_window_mk;

  always_comb begin
    release_slot = '0;
    if (!restarted_mk && (cursor_step != '0) && (cursor_step <= window_t'(2))) begin
      release_slot[cursor_window_mk[WINDOW_SLOT_WIDTH-1:0]] = 1'b1;
      if (cursor_step == window_t'(2)) begin
        release_slot[WINDOW_SLOT_WIDTH'(cursor_window_mk[WINDOW_SLOT_WIDTH-1:0]+1'b1)] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cursor_window_mk <= '0;
      restarted_mk <= 1'b0;
    end else begin
      cursor_window_mk <= pick_mark_window;
      restarted_mk <= job_mark_clear || parse_mark_flush || parse_mark_resume;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_pick_marks_mk <= '0;
    end else if (job_mark_clear || parse_mark_flush || parse_mark_resume) begin
      mark_pick_marks_mk <= '0;
    end else begin
      for (int slot = 0; slot < WINDOWS; slot++) begin
        if (window_step && (window_slot == WINDOW_SLOT_WIDTH'(slot))) begin
          mark_pick_marks_mk[slot] <= window_marks;
        end else if (release_slot[slot]) begin
          mark_pick_marks_mk[slot] <= '0;
        end
      end
    end
  end

  // Walk state, and the position below which marks are final
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_mk <= '0;
      halted_mk <= 1'b0;
    end else begin
      window_mk <= window_next;
      halted_mk <= halted_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_mk <= '0;
      visited_mk <= 1'b0;
      mark_pick_limit_mk <= '0;
    end else if (job_mark_clear) begin
      entry_mk <= '0;
      visited_mk <= 1'b0;
      mark_pick_limit_mk <= '0;
    end else if (parse_mark_resume) begin
      entry_mk <= reach_t'(parse_mark_resume_pos[WINDOW_OFFSET_WIDTH-1:0]);
      visited_mk <= 1'b0;
      mark_pick_limit_mk <= {
        parse_mark_resume_pos[POS_WIDTH-1:WINDOW_OFFSET_WIDTH], WINDOW_OFFSET_WIDTH'(0)
      };
    end else if (!parse_mark_flush && window_step) begin
      case (exit_walk.kind)
        WALK_HOLD, WALK_HALT: begin
          entry_mk <= exit_walk.reach;
          visited_mk <= 1'b1;
          mark_pick_limit_mk <= window_start + pos_t'(exit_walk.reach);
        end
        default: begin
          entry_mk <= exit_walk.reach - reach_t'(WINDOW_BYTES);
          visited_mk <= 1'b0;
          mark_pick_limit_mk <= window_start + pos_t'(WINDOW_BYTES);
        end
      endcase
    end
  end

  function automatic logic walk_in(input lzd_walk_t walk, input int start, input int bytes);
    return (walk.kind == WALK_ON) && (walk.reach >= reach_t'(start)) &&
        (walk.reach < reach_t'(start + bytes));
  endfunction

endmodule
