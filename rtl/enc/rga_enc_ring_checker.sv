// Output ring occupancy and chunk-end queue checks
module rga_enc_ring_checker
  import rga_pkg::*;
  import rga_enc_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       push,
    input logic                       pop,
    input logic [RING_FILL_WIDTH-1:0] fill,
    input logic                       end_push,
    input logic                       end_in_ready,
    input logic                       end_valid,
    input logic [RING_FILL_WIDTH-1:0] end_distance,
    input logic [OUT_COUNT_WIDTH-1:0] beat_count,
    input logic                       ring_out_valid
);

  fill_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) fill <= RING_FILL_WIDTH'(RING_BYTES));

  // The room flag keeps a chunk end from meeting a full queue
  end_not_lost_a :
  assert property (@(posedge clk) disable iff (!rst_n) end_push |-> end_in_ready);

  // A queued chunk end lies within the bytes held
  end_inside_fill_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_valid |-> (end_distance != '0) && (end_distance <= fill));

  beat_within_fill_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ring_out_valid |-> (beat_count != '0) && (RING_FILL_WIDTH'(beat_count) <= fill));

  no_push_past_room_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      push && !pop |=> fill <= RING_FILL_WIDTH'(RING_BYTES));

endmodule
