// Parked-read checks: list pushes, picks and the lane hand-over
module rga_host_hazard_park_checker
  import rga_pkg::*;
  import rga_host_hazard_pkg::*;
#(
    parameter int unsigned SLOTS = HAZARD_SLOTS
) (
    input logic              clk,
    input logic              rst_n,
    input logic              lane_park_push_h,
    input slot_t             lane_park_slot_h,
    input logic              lane_park_leave_h,
    input logic              park_lane_select_q,
    input logic              wake,
    input slot_t             wake_slot,
    input logic              advance_q,
    input logic  [SLOTS-1:0] listed_q
);

  // A held slot takes pushes and a released one gives up reads, never both
  push_not_picked_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_park_push_h && wake |-> (lane_park_slot_h != wake_slot));

  // The lane gets a parked read only in the cycle after its pick
  select_follows_pick_a :
  assert property (@(posedge clk) disable iff (!rst_n) wake |=> park_lane_select_q && advance_q);

  pick_listed_a :
  assert property (@(posedge clk) disable iff (!rst_n) wake |-> listed_q[wake_slot]);

  leave_selected_a :
  assert property (@(posedge clk) disable iff (!rst_n) lane_park_leave_h |-> park_lane_select_q);

endmodule
