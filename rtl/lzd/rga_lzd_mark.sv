// LZ4 decoder token marker
//
// Walks the token chain one 64-byte stream window per cycle, ahead of the
// parser, and keeps one mark bit per stream buffer position where a sequence
// token starts. Each step crosses an 8-byte group with its precomputed group
// chain, so the only loop is eight small AND-OR steps. The walk holds at a token
// whose header bytes have not arrived, and a literal length with more than one
// extension byte stops it until the parser names the next token.
module rga_lzd_mark
  import rga_lzd_pkg::*;
(
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           job_mark_clear,
    input  lzd_head_t [STREAM_BYTES-1:0]                   stream_head,
    input  lzd_jump_t [STREAM_BYTES-1:0]                   stream_jump,
    input  pos_t                                           stream_write_pos,
    input  logic                                           stream_total_known,
    input  pos_t                                           stream_total_pos,
    input  window_t                                        pick_mark_window,
    input  logic                                           parse_mark_flush,
    input  logic                                           parse_mark_resume,
    input  pos_t                                           parse_mark_resume_pos,
    output logic      [     WINDOWS-1:0][WINDOW_BYTES-1:0] mark_pick_marks_mk,
    output pos_t                                           mark_pick_limit_mk
);

  window_t window_mk;
  reach_t entry_mk;
  logic visited_mk;
  logic halted_mk;

  logic [WINDOW_SLOT_WIDTH-1:0] window_slot;
  pos_t window_start;
  pos_t window_written;
  logic window_ready;
  logic window_ahead;
  logic window_step;
  lzd_jump_t [WINDOW_BYTES-1:0] window_jump;
  lzd_head_t [WINDOW_BYTES-1:0] window_head;

  assign window_slot = window_mk[WINDOW_SLOT_WIDTH-1:0];
  assign window_start = {window_mk, WINDOW_OFFSET_WIDTH'(0)};
  assign window_written = stream_write_pos - window_start;
  assign window_jump = stream_jump[window_slot*WINDOW_BYTES+:WINDOW_BYTES];
  assign window_head = stream_head[window_slot*WINDOW_BYTES+:WINDOW_BYTES];

  // A window is walked as soon as its first byte is in, and never more than
  // six windows ahead of the parser, so that its mark slot is free
  assign window_ready = stream_total_known ? (window_start < stream_total_pos) :
      (stream_write_pos > window_start);
  assign window_ahead = (window_t'(window_mk - pick_mark_window) < window_t'(WINDOWS - 1));
  assign window_step = !halted_mk && window_ready && window_ahead;

  // Chain through the eight groups. The walk's position is kept one-hot, so
  // each group step is an AND-OR rather than a select, a compare and an add.
  logic [WINDOW_BYTES-1:0] entry_onehot;
  logic [WINDOW_BYTES-1:0] leaves;
  logic [WINDOW_BYTES-1:0] entered;
  logic [WINDOW_BYTES-1:0] chain_marks;
  reach_t chain_exit;
  logic chain_halt;

  always_comb begin
    for (int offset = 0; offset < WINDOW_BYTES; offset++) begin
      entry_onehot[offset] = (entry_mk == reach_t'(offset));
      leaves[offset] = window_jump[offset].halt ||
          (window_jump[offset].target >= reach_t'(WINDOW_BYTES));
    end
  end

  // Decoded targets. A group chain always leaves its own group, so only the
  // bits of later groups exist, and a group's entry depends on earlier groups
  // alone. Each entry bit is then one wide AND-OR over the entries before it.
  for (genvar target = 0; target < WINDOW_BYTES; target++) begin : g_entry
    localparam int unsigned GROUP_START = (target / GROUP_BYTES) * GROUP_BYTES;

    if (GROUP_START == 0) begin : g_first
      assign entered[target] = entry_onehot[target];
    end else begin : g_later
      logic [GROUP_START-1:0] reaches;

      for (genvar offset = 0; offset < GROUP_START; offset++) begin : g_from
        assign reaches[offset] = entered[offset] && !leaves[offset] &&
            (window_jump[offset].target[WINDOW_OFFSET_WIDTH-1:0] == WINDOW_OFFSET_WIDTH'(target));
      end

      assign entered[target] = entry_onehot[target] || (|reaches);
    end
  end

  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      chain_marks[group*GROUP_BYTES+:GROUP_BYTES] = '0;
      for (int offset = group * GROUP_BYTES; offset < (group + 1) * GROUP_BYTES; offset++) begin
        chain_marks[group*GROUP_BYTES+:GROUP_BYTES] = chain_marks[group*GROUP_BYTES+:GROUP_BYTES] |
            ({GROUP_BYTES{entered[offset]}} & window_jump[offset].marks);
      end
    end
  end

  // Exactly one entered group chain leaves the window, unless the walk
  // started beyond it
  always_comb begin
    chain_exit = (entry_mk >= reach_t'(WINDOW_BYTES)) ? entry_mk : '0;
    chain_halt = 1'b0;
    for (int offset = 0; offset < WINDOW_BYTES; offset++) begin
      if (entered[offset] && leaves[offset]) begin
        chain_exit = chain_exit | window_jump[offset].target;
        chain_halt = chain_halt | window_jump[offset].halt;
      end
    end
  end

  // The first token whose header bytes are not all in holds the walk. Its
  // position is right, and every mark behind it is not.
  logic [WINDOW_BYTES-1:0] header_in;
  logic [WINDOW_BYTES-1:0] total_keep;
  logic [WINDOW_BYTES-1:0] new_keep;
  logic hold;
  logic [WINDOW_OFFSET_WIDTH-1:0] hold_offset;
  logic [WINDOW_BYTES-1:0] before_hold;
  logic [WINDOW_BYTES-1:0] window_marks;

  always_comb begin
    for (int offset = 0; offset < WINDOW_BYTES; offset++) begin
      header_in[offset] = stream_total_known || ((pos_t'(offset) < window_written) &&
          (!window_head[offset].literal_ext || (pos_t'(offset + 1) < window_written)));
      total_keep[offset] = !stream_total_known ||
          (window_start + pos_t'(offset) < stream_total_pos);
      new_keep[offset] = (reach_t'(offset) >= entry_mk);
    end
  end

  logic [WINDOW_BYTES-1:0] missing;
  logic [WINDOW_BYTES-1:0] missing_so_far;

  always_comb begin
    for (int offset = 0; offset < WINDOW_BYTES; offset++) begin
      missing[offset] = chain_marks[offset] && !header_in[offset];
    end
    for (int offset = 0; offset < WINDOW_BYTES; offset++) begin
      missing_so_far[offset] = |(missing & WINDOW_BYTES'((65'(1) << (offset + 1)) - 1));
      before_hold[offset] = !missing_so_far[offset];
    end
  end

  always_comb begin
    hold = missing_so_far[WINDOW_BYTES-1];
    hold_offset = '0;
    for (int offset = 0; offset < WINDOW_BYTES; offset++) begin
      if (missing[offset] && ((offset == 0) || !missing_so_far[(offset+WINDOW_BYTES-1)%WINDOW_BYTES])) begin
        hold_offset = hold_offset | WINDOW_OFFSET_WIDTH'(offset);
      end
    end
  end

  always_comb begin
    for (int offset = 0; offset < WINDOW_BYTES; offset++) begin
      if (new_keep[offset]) begin
        window_marks[offset] = chain_marks[offset] && before_hold[offset] && total_keep[offset];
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

  // Walk state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_mk  <= '0;
      entry_mk   <= '0;
      visited_mk <= 1'b0;
      halted_mk  <= 1'b0;
    end else if (job_mark_clear) begin
      window_mk  <= '0;
      entry_mk   <= '0;
      visited_mk <= 1'b0;
      halted_mk  <= 1'b0;
    end else if (parse_mark_resume) begin
      window_mk  <= parse_mark_resume_pos[POS_WIDTH-1:WINDOW_OFFSET_WIDTH];
      entry_mk   <= reach_t'(parse_mark_resume_pos[WINDOW_OFFSET_WIDTH-1:0]);
      visited_mk <= 1'b0;
      halted_mk  <= 1'b0;
    end else if (parse_mark_flush) begin
      halted_mk <= 1'b1;
    end else if (window_step) begin
      if (hold) begin
        entry_mk   <= reach_t'(hold_offset);
        visited_mk <= 1'b1;
      end else if (chain_halt) begin
        entry_mk   <= chain_exit;
        visited_mk <= 1'b1;
        halted_mk  <= 1'b1;
      end else begin
        window_mk  <= window_mk + 1'b1;
        entry_mk   <= chain_exit - reach_t'(WINDOW_BYTES);
        visited_mk <= 1'b0;
      end
    end
  end

  // Marks below this position are final
  assign mark_pick_limit_mk = window_start + (visited_mk ? pos_t'(entry_mk) : '0);

endmodule
