// Walk-step checks, bound to the LZ4 decoder token marker
module rga_lzd_mark_walk_checker
  import rga_lzd_pkg::*;
(
    input logic    clk,
    input logic    rst_n,
    input logic    table_valid_tb,
    input logic    table_same_tb,
    input window_t target_window,
    input logic [WINDOW_SLOT_WIDTH-1:0] mark_stream_slot,
    input window_t window_mk,
    input logic    ahead_mk,
    input window_t pick_mark_window
);

  // Window the table was built for, and the window summarized for the table
  window_t window_tb;
  logic [WINDOW_SLOT_WIDTH-1:0] summary_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_tb <= '0;
      summary_slot <= '0;
    end else begin
      window_tb <= target_window;
      summary_slot <= mark_stream_slot;
    end
  end

  // The table reads the summaries of its own window
  summary_window_a :
  assert property (@(posedge clk) disable iff (!rst_n) target_window[WINDOW_SLOT_WIDTH-1:0] == summary_slot);

  // The registered table match stands for the window compare it replaces
  table_same_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      table_valid_tb |-> (table_same_tb == (window_tb == window_mk)));

  // The registered distance bound is never looser than the live one
  ahead_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ahead_mk |-> (window_t'(window_mk - pick_mark_window) < window_t'(WINDOWS - 1)));

endmodule
