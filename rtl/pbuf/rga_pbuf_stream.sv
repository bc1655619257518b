// Page-buffer eviction streams: one slot per compressor, its line reads and output FIFO
//
// A slot takes the next queued frame and reads lines 0 to 63, one whole line
// per access, in any bank that the host lanes and fills leave free, round
// robin over the slots. A read waits while a merge of its line is at B or C,
// so a streamed line always holds every write merged before it.
module rga_pbuf_stream
  import rga_pkg::*;
  import rga_pbuf_pkg::*;
#(
    parameter int unsigned FRAMES = 16,
    parameter int unsigned STREAMS = 1,
    localparam int unsigned FRAME_BITS = $clog2(FRAMES),
    localparam int unsigned STREAM_BITS = (STREAMS > 1) ? $clog2(STREAMS) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic top_pbuf_clear,

    // Next queued frame
    input  logic                  pick_stream_valid,
    input  logic [FRAME_BITS-1:0] pick_stream_frame,
    output logic                  stream_pick_take,

    // Banks taken at A, and merges at B and C
    input logic  [LINE_BANKS-1:0] lane_stream_bank_busy_a,
    input logic                   lines_stream_write_b_valid,
    input logic  [FRAME_BITS-1:0] lines_stream_write_b_frame,
    input line_t                  lines_stream_write_b_line,
    input logic                   lines_stream_fill_b_valid,
    input logic  [FRAME_BITS-1:0] lines_stream_fill_b_frame,
    input line_t                  lines_stream_fill_b_line,
    input logic                   lines_stream_write_c_valid,
    input logic  [FRAME_BITS-1:0] lines_stream_write_c_frame,
    input line_t                  lines_stream_write_c_line,
    input logic                   lines_stream_fill_c_valid,
    input logic  [FRAME_BITS-1:0] lines_stream_fill_c_frame,
    input line_t                  lines_stream_fill_c_line,

    // Line read at A, and the line at B
    output logic                                stream_lines_go_a,
    output logic              [STREAM_BITS-1:0] stream_lines_pick_a,
    output logic              [ FRAME_BITS-1:0] stream_lines_frame_a,
    output line_t                               stream_lines_line_a,
    input  logic                                lines_stream_valid_b,
    input  logic              [STREAM_BITS-1:0] lines_stream_pick_b,
    input  pbuf_stream_line_t                   lines_stream_beat_b,

    // The write merging at C lands on a line this frame's stream has read
    output logic stream_frame_redirty_c,

    // Eviction streams, one per compressor
    output logic              pbuf_lzc_valid[STREAMS],
    input  logic              lzc_pbuf_ready[STREAMS],
    output pbuf_stream_line_t pbuf_lzc_line [STREAMS]
);

  typedef logic [FRAME_BITS-1:0] frame_index_t;
  typedef logic [STREAM_BITS-1:0] stream_t;
  typedef logic [$clog2(STREAM_DEPTH+1)-1:0] credit_t;

  typedef struct packed {
    logic active;
    frame_index_t frame;
    line_count_t issued;
    line_count_t read;
  } stream_slot_t;

  function automatic logic merge_at(input logic valid, input frame_index_t frame, input line_t line,
                                    input frame_index_t slot_frame, input line_t slot_line);
    return valid && (frame == slot_frame) && (line == slot_line);
  endfunction

  stream_slot_t               slot_q          [STREAMS];
  stream_t                    rr_q;
  logic                       stream_in_valid [STREAMS];
  logic                       stream_in_ready [STREAMS];
  logic                       stream_pop      [STREAMS];
  credit_t                    stream_count    [STREAMS];
  credit_t                    outstanding     [STREAMS];

  // Slots that may read their next line this cycle
  logic         [STREAMS-1:0] want;
  line_t                      slot_line       [STREAMS];
  credit_t                    stream_pop_count[STREAMS];
  int                         stream_index;

  // Lines read and not yet taken: one at B and those in the FIFO
  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      outstanding[s] = stream_count[s] + credit_t'(stream_in_valid[s]);
    end
  end

  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      slot_line[s] = slot_q[s].issued[LINE_INDEX_WIDTH-1:0];
      stream_pop_count[s] = credit_t'(stream_pop[s]);
      want[s] = slot_q[s].active && !slot_q[s].issued[LINE_INDEX_WIDTH] &&
          ((outstanding[s] - stream_pop_count[s]) < credit_t'(STREAM_DEPTH)) &&
          !lane_stream_bank_busy_a[line_bank(
        slot_line[s]
      )] && !merge_at(
        lines_stream_write_b_valid,
        lines_stream_write_b_frame,
        lines_stream_write_b_line,
        slot_q[s].frame,
        slot_line[s]
      ) && !merge_at(
        lines_stream_fill_b_valid,
        lines_stream_fill_b_frame,
        lines_stream_fill_b_line,
        slot_q[s].frame,
        slot_line[s]
      ) && !merge_at(
        lines_stream_write_c_valid,
        lines_stream_write_c_frame,
        lines_stream_write_c_line,
        slot_q[s].frame,
        slot_line[s]
      ) && !merge_at(
        lines_stream_fill_c_valid,
        lines_stream_fill_c_frame,
        lines_stream_fill_c_line,
        slot_q[s].frame,
        slot_line[s]
      );
    end
    stream_lines_go_a   = 1'b0;
    stream_lines_pick_a = '0;
    for (int k = STREAMS - 1; k >= 0; k--) begin
      stream_index = int'(rr_q) + k;
      if (stream_index >= STREAMS) begin
        stream_index = stream_index - STREAMS;
      end
      if (want[stream_index]) begin
        stream_lines_go_a   = 1'b1;
        stream_lines_pick_a = stream_t'(stream_index);
      end
    end
  end

  assign stream_lines_frame_a = slot_q[stream_lines_pick_a].frame;
  assign stream_lines_line_a  = slot_line[stream_lines_pick_a];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_q <= '0;
    end else if (stream_lines_go_a) begin
      rr_q <= (int'(stream_lines_pick_a) == STREAMS - 1) ? '0 : stream_lines_pick_a + 1'b1;
    end
  end

  // Free slot for the next queued frame
  stream_t start_slot;

  always_comb begin
    stream_pick_take = 1'b0;
    start_slot = '0;
    for (int s = STREAMS - 1; s >= 0; s--) begin
      if (!slot_q[s].active && (outstanding[s] == '0)) begin
        stream_pick_take = 1'b1;
        start_slot = stream_t'(s);
      end
    end
    stream_pick_take = stream_pick_take && pick_stream_valid && !top_pbuf_clear;
  end

  // Slot progress
  logic done_b;

  assign done_b = lines_stream_valid_b && lines_stream_beat_b.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < STREAMS; s++) begin
        slot_q[s] <= '0;
      end
    end else begin
      for (int s = 0; s < STREAMS; s++) begin
        if (stream_pick_take && (int'(start_slot) == s)) begin
          slot_q[s].active <= 1'b1;
          slot_q[s].frame  <= pick_stream_frame;
          slot_q[s].issued <= '0;
          slot_q[s].read   <= '0;
        end
        if (stream_lines_go_a && (int'(stream_lines_pick_a) == s)) begin
          slot_q[s].issued <= slot_q[s].issued + 1'b1;
        end
        if (lines_stream_valid_b && (int'(lines_stream_pick_b) == s)) begin
          slot_q[s].read <= slot_q[s].read + 1'b1;
          if (done_b) begin
            slot_q[s].active <= 1'b0;
          end
        end
      end
    end
  end

  // Re-dirty: the stream of this frame has already read the line
  always_comb begin
    stream_frame_redirty_c = 1'b0;
    for (int s = 0; s < STREAMS; s++) begin
      if (slot_q[s].active && (slot_q[s].frame == lines_stream_write_c_frame) &&
          (slot_q[s].read > line_count_t'(lines_stream_write_c_line))) begin
        stream_frame_redirty_c = 1'b1;
      end
    end
    stream_frame_redirty_c = stream_frame_redirty_c && lines_stream_write_c_valid;
  end

  // Output FIFOs
  for (genvar s = 0; s < STREAMS; s++) begin : g_stream
    assign stream_in_valid[s] = lines_stream_valid_b && (int'(lines_stream_pick_b) == s);
    assign stream_pop[s] = pbuf_lzc_valid[s] && lzc_pbuf_ready[s];

    rga_fifo #(
        .DEPTH (STREAM_DEPTH),
        .data_t(pbuf_stream_line_t)
    ) stream_fifo (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(stream_in_valid[s]),
        .in_ready(stream_in_ready[s]),
        .in_data(lines_stream_beat_b),
        .out_valid(pbuf_lzc_valid[s]),
        .out_ready(lzc_pbuf_ready[s]),
        .out_data(pbuf_lzc_line[s]),
        .fifo_count(stream_count[s])
    );
  end

endmodule
