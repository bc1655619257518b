// LZ4 decoder token pick
//
// Offers the parser the next four marked tokens of a 128-byte region at the
// cursor, each with its header summary and class, and moves the cursor past
// the ones the parser takes. How many it takes is worked out here from the
// precomputed classes, beside the picks rather than behind them, so the
// cursor loop is a find-first-four over 128 positions and a select. After a
// flush the cursor waits for the parser to name the position where the token
// chain resumes. The summaries come from a block of four windows that the
// stream buffer built for the cursor's window of the cycle before, and the
// cursor never moves on by more than two windows.
module rga_lzd_pick
  import rga_lzd_pkg::*;
(
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  logic                                                  job_pick_clear,
    input  lzd_head_t   [      BLOCK_BYTES-1:0]                   stream_pick_head,
    input  lzd_class_t  [      BLOCK_BYTES-1:0]                   stream_pick_class,
    input  logic        [          WINDOWS-1:0][WINDOW_BYTES-1:0] mark_pick_marks_mk,
    input  pos_t                                                  mark_pick_limit_mk,
    input  logic                                                  parse_mark_flush,
    input  logic                                                  parse_mark_resume,
    input  pos_t                                                  parse_mark_resume_pos,
    input  logic                                                  parse_pick_enable,
    output window_t                                               pick_mark_window,
    output logic        [WINDOW_SLOT_WIDTH-1:0]                   pick_stream_slot,
    output slot_count_t                                           pick_parse_take,
    output lzd_pick_t   [            SLOTS-1:0]                   pick_parse_token,
    output logic                                                  pick_parse_waiting,
    output pos_t                                                  pick_parse_cursor
);

  pos_t cursor_pk;
  logic waiting_pk;
  logic [WINDOW_SLOT_WIDTH-1:0] block_slot_pk;

  // Region of the cursor's window and the next one
  window_t region_window;
  pos_t region_start;
  logic [WINDOW_SLOT_WIDTH-1:0] low_slot;
  logic [WINDOW_SLOT_WIDTH-1:0] high_slot;
  logic [1:0] block_offset;
  logic [REGION_BYTES-1:0] region_marks;
  lzd_head_t [REGION_BYTES-1:0] region_head;
  lzd_class_t [REGION_BYTES-1:0] region_class;
  pos_t limit_offset;
  logic [REGION_BYTES-1:0] region_valid;

  assign region_window = cursor_pk[POS_WIDTH-1:WINDOW_OFFSET_WIDTH];
  assign region_start = {region_window, WINDOW_OFFSET_WIDTH'(0)};
  assign low_slot = region_window[WINDOW_SLOT_WIDTH-1:0];
  assign high_slot = low_slot + 1'b1;
  assign region_marks = {mark_pick_marks_mk[high_slot], mark_pick_marks_mk[low_slot]};
  assign block_offset = 2'(low_slot - block_slot_pk);

  always_comb begin
    case (block_offset)
      2'd0: begin
        region_head  = stream_pick_head[0+:REGION_BYTES];
        region_class = stream_pick_class[0+:REGION_BYTES];
      end
      2'd1: begin
        region_head  = stream_pick_head[WINDOW_BYTES+:REGION_BYTES];
        region_class = stream_pick_class[WINDOW_BYTES+:REGION_BYTES];
      end
      default: begin
        region_head  = stream_pick_head[2*WINDOW_BYTES+:REGION_BYTES];
        region_class = stream_pick_class[2*WINDOW_BYTES+:REGION_BYTES];
      end
    endcase
  end
  assign limit_offset = mark_pick_limit_mk - region_start;

  always_comb begin
    for (int index = 0; index < REGION_BYTES; index++) begin
      region_valid[index] = !waiting_pk && region_marks[index] &&
          (REGION_INDEX_WIDTH'(index) >= {1'b0, cursor_pk[WINDOW_OFFSET_WIDTH-1:0]});
    end
  end

  // First four marks. Counts up to four are kept as thermometer codes, and
  // the counts of all prefixes are formed in seven doubling steps, so that no
  // add ripples through the 128 positions.
  typedef logic [SLOTS-1:0] count_code_t;

  count_code_t [REGION_INDEX_WIDTH:0][REGION_BYTES-1:0] count_level;
  count_code_t [REGION_BYTES-1:0] count_through;
  logic [SLOTS-1:0][REGION_BYTES-1:0] pick_onehot;
  logic [SLOTS-1:0][REGION_INDEX_WIDTH-1:0] pick_index;

  for (genvar index = 0; index < REGION_BYTES; index++) begin : g_count
    assign count_level[0][index] = count_code_t'(region_valid[index]);

    for (genvar level = 0; level < REGION_INDEX_WIDTH; level++) begin : g_level
      if (index >= (1 << level)) begin : g_combine
        assign count_level[level+1][index] = combine(
            count_level[level][index-(1<<level)], count_level[level][index]
        );
      end else begin : g_keep
        assign count_level[level+1][index] = count_level[level][index];
      end
    end
  end

  assign count_through = count_level[REGION_INDEX_WIDTH];

  always_comb begin
    for (int index = 0; index < REGION_BYTES; index++) begin
      count_code_t earlier;
      earlier = (index == 0) ? '0 : count_through[(index+REGION_BYTES-1)%REGION_BYTES];
      for (int slot = 0; slot < SLOTS; slot++) begin
        pick_onehot[slot][index] = region_valid[index] && at_least(earlier, slot) &&
            !at_least(earlier, slot + 1);
      end
    end
  end

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      pick_parse_token[slot] = '0;
      pick_index[slot] = '0;
      pick_parse_token[slot].valid = |pick_onehot[slot];
      for (int index = 0; index < REGION_BYTES; index++) begin
        if (pick_onehot[slot][index]) begin
          pick_index[slot] = pick_index[slot] | REGION_INDEX_WIDTH'(index);
          pick_parse_token[slot].head = pick_parse_token[slot].head | region_head[index];
          pick_parse_token[slot].class_bits = pick_parse_token[slot].class_bits | region_class[index];
        end
      end
      pick_parse_token[slot].pos = region_start + pos_t'(pick_index[slot]);
    end
  end

  // Tokens the parser takes: every complete one up to the first that is not,
  // and that one too when it ends the parse step (an error, the final
  // sequence, an open literal run, or a long literal length in slot 0)
  logic [REGION_BYTES-1:0] stop_mark;
  logic [REGION_BYTES-1:0] stop_before;
  logic [REGION_BYTES-1:0] stop_first;
  count_code_t taken_code;
  logic stop_found;
  logic stop_taken;
  slot_count_t take;

  always_comb begin
    for (int index = 0; index < REGION_BYTES; index++) begin
      stop_mark[index] = region_valid[index] &&
          (!region_class[index].full || region_class[index].error);
    end
  end

  logic [REGION_INDEX_WIDTH:0][REGION_BYTES-1:0] stop_level;

  for (genvar index = 0; index < REGION_BYTES; index++) begin : g_stop
    assign stop_level[0][index] = stop_mark[index];

    for (genvar level = 0; level < REGION_INDEX_WIDTH; level++) begin : g_level
      if (index >= (1 << level)) begin : g_combine
        assign stop_level[level+1][index] = stop_level[level][index] |
            stop_level[level][index-(1<<level)];
      end else begin : g_keep
        assign stop_level[level+1][index] = stop_level[level][index];
      end
    end

    if (index == 0) begin : g_first
      assign stop_before[index] = 1'b0;
    end else begin : g_later
      assign stop_before[index] = stop_level[REGION_INDEX_WIDTH][index-1];
    end
    assign stop_first[index] = stop_mark[index] && !stop_before[index];
  end

  always_comb begin
    stop_found = |stop_mark;
    taken_code = stop_found ? '0 : count_through[REGION_BYTES-1];
    stop_taken = 1'b0;
    for (int index = 0; index < REGION_BYTES; index++) begin
      count_code_t earlier;
      earlier = (index == 0) ? '0 : count_through[(index+REGION_BYTES-1)%REGION_BYTES];
      if (stop_first[index]) begin
        taken_code = taken_code | earlier;
        stop_taken = stop_taken ||
            (!at_least(earlier, SLOTS) &&
             (region_class[index].error || region_class[index].final_seq ||
              region_class[index].open || (region_class[index].multi && !at_least(earlier, 1))));
      end
    end
    take = '0;
    for (int count = 1; count <= SLOTS; count++) begin
      if (at_least(taken_code, count)) begin
        take = slot_count_t'(count);
      end
    end
    if (stop_taken) begin
      take = take + 1'b1;
    end
    if (!parse_pick_enable) begin
      take = '0;
    end
  end

  assign pick_parse_take = take;

  // Cursor: past the tokens taken, onto the first one left, or to the end of
  // the marks. After a resume it may sit ahead of the marks until its window
  // is walked, and it must never fall back onto stale marks.
  pos_t marked_end;
  pos_t cursor_next;

  assign marked_end = (limit_offset < pos_t'(REGION_BYTES)) ? mark_pick_limit_mk :
      region_start + pos_t'(REGION_BYTES);

  always_comb begin
    cursor_next = cursor_pk;
    if (take == slot_count_t'(SLOTS)) begin
      cursor_next = pick_parse_token[SLOTS-1].pos + 1'b1;
    end else begin
      for (int slot = SLOTS - 1; slot >= 0; slot--) begin
        if (slot_count_t'(slot) >= take && pick_parse_token[slot].valid) begin
          cursor_next = pick_parse_token[slot].pos;
        end
      end
      if (!pick_parse_token[take[SLOT_WIDTH-1:0]].valid && (marked_end > cursor_pk)) begin
        cursor_next = marked_end;
      end
    end
  end

  // Block of summaries for the next cycle, from the cursor's window or from
  // where the cursor is loaded
  always_comb begin
    if (job_pick_clear) begin
      pick_stream_slot = '0;
    end else if (parse_mark_resume) begin
      pick_stream_slot = parse_mark_resume_pos[WINDOW_OFFSET_WIDTH+:WINDOW_SLOT_WIDTH];
    end else begin
      pick_stream_slot = low_slot;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_slot_pk <= '0;
    end else begin
      block_slot_pk <= pick_stream_slot;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cursor_pk  <= '0;
      waiting_pk <= 1'b0;
    end else if (job_pick_clear) begin
      cursor_pk  <= '0;
      waiting_pk <= 1'b0;
    end else if (parse_mark_resume) begin
      cursor_pk  <= parse_mark_resume_pos;
      waiting_pk <= 1'b0;
    end else if (parse_mark_flush) begin
      waiting_pk <= 1'b1;
    end else if (!waiting_pk) begin
      cursor_pk <= cursor_next;
    end
  end

  assign pick_mark_window   = region_window;
  assign pick_parse_waiting = waiting_pk;
  assign pick_parse_cursor  = cursor_pk;

  // Thermometer count code: bit k - 1 is set when the count is at least k
  function automatic logic at_least(input count_code_t code, input int count);
    if (count == 0) begin
      return 1'b1;
    end
    if (count > SLOTS) begin
      return 1'b0;
    end
    return code[count-1];
  endfunction

  function automatic count_code_t combine(input count_code_t low, input count_code_t high);
    count_code_t sum;
    for (int count = 1; count <= SLOTS; count++) begin
      sum[count-1] = 1'b0;
      for (int part = 0; part <= count; part++) begin
        sum[count-1] = sum[count-1] || (at_least(low, part) && at_least(high, count - part));
      end
    end
    return sum;
  endfunction

endmodule
