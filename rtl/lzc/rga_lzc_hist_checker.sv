// Counter bank turns and drains of one histogram stream
module rga_lzc_hist_checker
  import rga_lzc_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          beat_valid,
    input rga_pkg::lz_lane_t [LANES-1:0] beat_lanes,
    input logic                          block_close,
    input logic                          counting_q,
    input logic                          active_bank_q,
    input logic              [      1:0] bank_clean_q,
    input logic                          close_c2,
    input logic                          drain_valid,
    input logic                          drain_grant
);

  function automatic int match_lanes(input rga_pkg::lz_lane_t [LANES-1:0] lanes);
    match_lanes = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (lanes[lane].kind == rga_pkg::LANE_MATCH) begin
        match_lanes++;
      end
    end
  endfunction

  count_after_init_a :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> counting_q);

  next_bank_clean_a :
  assert property (@(posedge clk) disable iff (!rst_n) block_close |-> bank_clean_q[!active_bank_q]);

  close_after_drain_a :
  assert property (@(posedge clk) disable iff (!rst_n) close_c2 |-> !drain_valid);

  two_distances_a :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> match_lanes(beat_lanes) <= 2);

  grant_when_asked_a :
  assert property (@(posedge clk) disable iff (!rst_n) drain_grant |-> drain_valid);

endmodule
