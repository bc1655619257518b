// Parser invariants
module rga_lzc_parse_checker
  import rga_lzc_pkg::*;
#(
    parameter int unsigned BLOCK_BYTES = rga_pkg::PAGE_BYTES
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               pipe_advance,
    input logic                               beat_valid_s11,
    input beat_info_t                         beat_info_s11,
    input logic                               carry_idle_s11,
    input match_event_t [EVENTS_PER_BEAT-1:0] events_s12
);

  localparam int unsigned BLOCK_BEATS = BLOCK_BYTES / LANES;

  // Blocks start with no match carried in
  block_starts_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      pipe_advance && beat_valid_s11
      && (beat_info_s11.beat & beat_t'(BLOCK_BEATS - 1)) == '0 |-> carry_idle_s11);

  // Match ends are reported in order, two at most per beat
  events_in_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      events_s12[1].valid |-> events_s12[0].valid && events_s12[0].finish <= events_s12[1].start
      && events_s12[1].index == events_s12[0].index + 1'b1);

  events_well_formed_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      events_s12[0].valid |->
      {1'b0, events_s12[0].finish} >= {1'b0, events_s12[0].start} + (POS_WIDTH + 1)'(rga_pkg::MATCH_MIN)
      && {1'b0, events_s12[0].finish} <= {1'b0, events_s12[0].start} + (POS_WIDTH + 1)'(rga_pkg::MATCH_MAX));

endmodule
