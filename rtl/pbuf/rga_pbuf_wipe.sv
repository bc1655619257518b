// Line wipe of dropped frames
//
// A dropped frame is zeroed in the line RAM before it returns to the free
// pool, so a new page always starts from empty lines and no per-line state
// is needed. We wipe one frame at a time, all eight banks side by side, and
// write a bank only in a cycle where no host write or fill takes it at
// stage A, so its write port is free two cycles later at stage C.
module rga_pbuf_wipe
  import rga_pkg::*;
  import rga_pbuf_pkg::*;
#(
    parameter int unsigned FRAMES = 16,
    localparam int unsigned FRAME_BITS = $clog2(FRAMES),
    localparam int unsigned ROW_WIDTH = LINE_INDEX_WIDTH - BANK_WIDTH
) (
    input logic clk,
    input logic rst_n,
    input logic top_pbuf_clear,

    // Next frame to wipe
    input  logic                  pick_wipe_valid,
    input  logic [FRAME_BITS-1:0] pick_wipe_frame,
    output logic                  wipe_pick_take,

    // Banks taken by the write and fill lanes at stage A
    input logic [LINE_BANKS-1:0] lane_wipe_bank_busy_a,

    // Word writes, one per bank, toward the line store
    output logic [LINE_BANKS-1:0]                wipe_lines_go_a,
    output logic [FRAME_BITS-1:0]                wipe_lines_frame_a,
    output logic [LINE_BANKS-1:0][ROW_WIDTH-1:0] wipe_lines_row_a,

    // Frame zeroed in the RAM, and a frame in progress
    output logic                  wipe_free_valid,
    output logic                  wipe_busy,
    output logic [FRAME_BITS-1:0] wipe_free_frame
);

  typedef logic [ROW_WIDTH-1:0] row_t;

  logic active_q;
  logic [FRAME_BITS-1:0] frame_q;
  logic [LINE_BANKS-1:0][ROW_WIDTH-1:0] row_q;
  logic [LINE_BANKS-1:0] done_q;
  logic drain_q;
  logic all_done;

  assign all_done = (done_q == '1);
  assign wipe_pick_take = !active_q && pick_wipe_valid && !top_pbuf_clear;
  assign wipe_lines_go_a = active_q ? (~done_q & ~lane_wipe_bank_busy_a) : '0;
  assign wipe_lines_frame_a = frame_q;
  assign wipe_lines_row_a = row_q;

  // The last words reach the RAM at stage C, so the frame is freed a cycle
  // after every bank has issued its last row
  assign wipe_free_valid = active_q && all_done && drain_q;
  assign wipe_free_frame = frame_q;
  assign wipe_busy = active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      frame_q  <= '0;
      row_q    <= '0;
      done_q   <= '0;
      drain_q  <= 1'b0;
    end else if (top_pbuf_clear) begin
      active_q <= 1'b0;
      drain_q  <= 1'b0;
    end else if (wipe_pick_take) begin
      active_q <= 1'b1;
      frame_q  <= pick_wipe_frame;
      row_q    <= '0;
      done_q   <= '0;
      drain_q  <= 1'b0;
    end else if (active_q) begin
      for (int b = 0; b < LINE_BANKS; b++) begin
        if (wipe_lines_go_a[b]) begin
          row_q[b] <= row_q[b] + 1'b1;
          if (row_q[b] == row_t'(BANK_LINES - 1)) begin
            done_q[b] <= 1'b1;
          end
        end
      end
      if (all_done) begin
        drain_q <= 1'b1;
      end
      if (wipe_free_valid) begin
        active_q <= 1'b0;
      end
    end
  end

endmodule
