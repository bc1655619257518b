// Two-stage find-first over a frame bitmap
//
// The group stage registers the lowest two candidates in every group of
// sixteen frames, leaving out the frame held in the pick register, and the
// pick stage takes the lowest group. The group stage lags the bitmap by a
// cycle, so the pick stage skips an entry equal to the frame it holds, which
// may be taken in this cycle. A pick that is not taken is held, which is safe
// because only its take clears the frame's candidate bit.
module rga_pbuf_pick
  import rga_pkg::*;
  import rga_pbuf_pkg::*;
#(
    parameter int unsigned FRAMES = 16,
    localparam int unsigned FRAME_BITS = $clog2(FRAMES),
    localparam int unsigned PICK_GROUPS = FRAMES / PICK_GROUP
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  top_pick_clear,
    input  logic [    FRAMES-1:0] frame_pick_candidate,
    input  logic                  frame_pick_take,
    output logic                  pick_frame_valid_q,
    output logic [FRAME_BITS-1:0] pick_frame_q
);

  typedef logic [FRAME_BITS-1:0] frame_index_t;

  typedef struct packed {
    logic first_valid;
    pick_index_t first;
    logic second_valid;
    pick_index_t second;
  } pick_entry_t;

  if ((PICK_GROUPS * PICK_GROUP != FRAMES) || (PICK_GROUPS > PICK_GROUP)) begin : g_pick_check
    $error("rga_pbuf_pick: the frame count must be a multiple of 16 up to 256");
  end

  function automatic frame_index_t pick_frame_of(input int group, input pick_index_t index);
    return frame_index_t'(group * PICK_GROUP) | frame_index_t'(index);
  endfunction

  logic         [     FRAMES-1:0]                       held;
  logic         [     FRAMES-1:0]                       open;
  pick_group_t                                          group_rest;
  pick_entry_t  [PICK_GROUPS-1:0]                       group_next;
  pick_entry_t  [PICK_GROUPS-1:0]                       group_q;
  pick_group_t                                          group_usable;
  logic         [ PICK_GROUP-1:0][PICK_INDEX_WIDTH-1:0] group_index;
  pick_index_t                                          group_first;
  logic                                                 pick_any;
  frame_index_t                                         pick_next;

  // Group stage
  always_comb begin
    held = '0;
    held[pick_frame_q] = pick_frame_valid_q;
    open = frame_pick_candidate & ~held;
    group_rest = '0;
    for (int g = 0; g < PICK_GROUPS; g++) begin
      group_next[g].first_valid = |open[g*PICK_GROUP+:PICK_GROUP];
      group_next[g].first = first_of_group(open[g*PICK_GROUP+:PICK_GROUP]);
      group_rest = open[g*PICK_GROUP+:PICK_GROUP];
      group_rest[group_next[g].first] = 1'b0;
      group_next[g].second_valid = |group_rest;
      group_next[g].second = first_of_group(group_rest);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_q <= '0;
    end else if (top_pick_clear) begin
      group_q <= '0;
    end else begin
      group_q <= group_next;
    end
  end

  // Pick stage
  always_comb begin
    group_usable = '0;
    group_index  = '0;
    for (int g = 0; g < PICK_GROUPS; g++) begin
      if (pick_frame_valid_q && (pick_frame_q == pick_frame_of(g, group_q[g].first))) begin
        group_usable[g] = group_q[g].second_valid;
        group_index[g]  = group_q[g].second;
      end else begin
        group_usable[g] = group_q[g].first_valid;
        group_index[g]  = group_q[g].first;
      end
    end
    group_first = first_of_group(group_usable);
    pick_any    = |group_usable;
    pick_next   = pick_frame_of(int'(group_first), group_index[group_first]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_frame_valid_q <= 1'b0;
      pick_frame_q       <= '0;
    end else if (top_pick_clear) begin
      pick_frame_valid_q <= 1'b0;
    end else if (frame_pick_take || !pick_frame_valid_q) begin
      pick_frame_valid_q <= pick_any;
      pick_frame_q       <= pick_next;
    end
  end

endmodule
