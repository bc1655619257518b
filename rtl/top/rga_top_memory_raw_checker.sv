// Raw builder checks: whole-line beats, requested line inside the job, output room
module rga_top_memory_raw_checker
  import rga_pkg::*;
  import rga_top_memory_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         beat_take,
    input dec_beat_t                    integ_raw_beat,
    input logic                         out_in_valid,
    input logic                         out_in_ready,
    input logic                         host_q,
    input logic                         chunk_last_seen_q,
    input logic      [RAW_LINE_WIDTH:0] written_q,
    input logic      [RAW_LINE_WIDTH:0] release_end_q
);

  // Raw segments are whole lines, so integrity sends whole-line beats
  whole_line_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_take |-> (integ_raw_beat.count == 7'(LINE_BYTES)));

  out_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) out_in_valid |-> out_in_ready);

  host_line_inside_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_q && chunk_last_seen_q |-> (release_end_q <= written_q));

endmodule
