// Frame side of the flush and invalidate commands
//
// A flush marks every dirty frame when it starts and steers the eviction
// sweep to marked frames until each has been committed by an eviction that
// started after the mark, or has left the page buffer. A poison conversion
// marks its one frame the same way. An invalidate walks the frames one per
// cycle and offers each clean, idle frame for a drop.
module rga_pbuf_cmd
  import rga_pkg::*;
  import rga_pbuf_pkg::*;
#(
    parameter int unsigned FRAMES = 16,
    localparam int unsigned FRAME_BITS = $clog2(FRAMES),
    localparam int unsigned GROUPS = FRAMES / SWEEP_GROUP
) (
    input logic clk,
    input logic rst_n,
    input logic top_pbuf_clear,

    // Commands
    input  logic cmd_pbuf_flush_start,
    input  logic cmd_pbuf_invalidate_start,
    output logic pbuf_cmd_flush_busy,
    output logic pbuf_cmd_invalidate_busy,
    output logic cmd_top_marked,

    // Frame state
    input logic [FRAMES-1:0] frame_cmd_dirty,
    input logic [FRAMES-1:0] frame_cmd_drop_ok,

    // Frame events
    input logic                  frame_cmd_evict_start,
    input logic [FRAME_BITS-1:0] frame_cmd_evict_frame,
    input logic                  frame_cmd_commit,
    input logic [FRAME_BITS-1:0] frame_cmd_commit_frame,
    input logic                  frame_cmd_commit_clean,
    input logic                  frame_cmd_withdraw,
    input logic [FRAME_BITS-1:0] frame_cmd_withdraw_frame,
    input logic [    FRAMES-1:0] frame_cmd_dropped,
    input logic                  frame_cmd_mark,
    input logic [FRAME_BITS-1:0] frame_cmd_mark_frame,

    // Eviction sweep
    output logic              cmd_sweep_flush,
    output logic [FRAMES-1:0] cmd_sweep_evict_mask,

    // Drop offers of the invalidate walk
    output logic                  cmd_offer_valid,
    output logic [FRAME_BITS-1:0] cmd_offer_frame,
    input  logic                  offer_cmd_taken
);

  // Cycles an offer waits for the hazard table before the walk moves on.
  // The table serves its eight op sources round robin, so a free page gets
  // at least two turns in this time.
  localparam int unsigned OFFER_WAIT = 16;
  localparam int unsigned WAIT_WIDTH = $clog2(OFFER_WAIT);

  if (GROUPS * SWEEP_GROUP != FRAMES) begin : g_group_check
    $error("rga_pbuf_cmd: the frame count must be a multiple of the sweep group");
  end

  typedef logic [FRAME_BITS-1:0] frame_index_t;

  // Flush marks
  logic [FRAMES-1:0] pending_q;
  logic [FRAMES-1:0] owned_q;
  logic [GROUPS-1:0] group_q;
  logic [1:0] start_delay_q;
  logic flush_run_q;
  logic [FRAMES-1:0] mark_frames;

  always_comb begin
    for (int f = 0; f < FRAMES; f++) begin
      mark_frames[f] = frame_cmd_mark && (frame_cmd_mark_frame == frame_index_t'(f));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      owned_q   <= '0;
    end else if (top_pbuf_clear) begin
      pending_q <= '0;
      owned_q   <= '0;
    end else if (cmd_pbuf_flush_start) begin
      pending_q <= frame_cmd_dirty | mark_frames;
      owned_q   <= '0;
    end else begin
      for (int f = 0; f < FRAMES; f++) begin
        if (mark_frames[f]) begin
          pending_q[f] <= 1'b1;
        end
        if (frame_cmd_evict_start && (frame_cmd_evict_frame == frame_index_t'(f)) && pending_q[f]) begin
          owned_q[f] <= 1'b1;
        end

        // A commit of an eviction that began before the flush counts only
        // if it leaves the frame clean, because a write may have merged
        // behind its stream before the flush started.
        if (frame_cmd_commit && (frame_cmd_commit_frame == frame_index_t'(f))) begin
          owned_q[f] <= 1'b0;
          if (owned_q[f] || frame_cmd_commit_clean) begin
            pending_q[f] <= 1'b0;
          end
        end
        if ((frame_cmd_withdraw && (frame_cmd_withdraw_frame == frame_index_t'(f))) ||
            frame_cmd_dropped[f]) begin
          pending_q[f] <= 1'b0;
          owned_q[f]   <= 1'b0;
        end
      end
    end
  end

  // Marked groups, one cycle behind the marks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_q       <= '0;
      start_delay_q <= '0;
    end else begin
      for (int g = 0; g < GROUPS; g++) begin
        group_q[g] <= |pending_q[g*SWEEP_GROUP+:SWEEP_GROUP];
      end
      start_delay_q <= {start_delay_q[0], cmd_pbuf_flush_start};
    end
  end

  assign cmd_sweep_flush = (group_q != '0);
  assign cmd_sweep_evict_mask = cmd_sweep_flush ? pending_q : '1;
  assign cmd_top_marked = cmd_sweep_flush;

  // A flush is busy until no frame is marked, its own or a conversion's.
  // Marks left without a flush do not make the next flush start look busy.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_run_q <= 1'b0;
    end else if (top_pbuf_clear) begin
      flush_run_q <= 1'b0;
    end else if (cmd_pbuf_flush_start) begin
      flush_run_q <= 1'b1;
    end else if ((start_delay_q == '0) && !cmd_sweep_flush) begin
      flush_run_q <= 1'b0;
    end
  end

  assign pbuf_cmd_flush_busy = (start_delay_q != '0) || (flush_run_q && cmd_sweep_flush);

  // Invalidate walk
  logic walk_active_q;
  frame_index_t walk_frame_q;
  logic [WAIT_WIDTH-1:0] wait_q;
  logic walk_candidate;
  logic walk_step;

  assign walk_candidate = frame_cmd_drop_ok[walk_frame_q];
  assign cmd_offer_valid = walk_active_q && walk_candidate;
  assign cmd_offer_frame = walk_frame_q;
  assign walk_step = walk_active_q &&
      (!walk_candidate || offer_cmd_taken || (wait_q == WAIT_WIDTH'(OFFER_WAIT - 1)));
  assign pbuf_cmd_invalidate_busy = walk_active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_active_q <= 1'b0;
      walk_frame_q  <= '0;
      wait_q        <= '0;
    end else if (top_pbuf_clear) begin
      walk_active_q <= 1'b0;
      wait_q        <= '0;
    end else if (cmd_pbuf_invalidate_start) begin
      walk_active_q <= 1'b1;
      walk_frame_q  <= '0;
      wait_q        <= '0;
    end else if (walk_step) begin
      walk_frame_q <= walk_frame_q + 1'b1;
      wait_q       <= '0;
      if (walk_frame_q == frame_index_t'(FRAMES - 1)) begin
        walk_active_q <= 1'b0;
      end
    end else if (cmd_offer_valid) begin
      wait_q <= wait_q + 1'b1;
    end
  end

endmodule
