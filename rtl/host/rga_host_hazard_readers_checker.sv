// Reader-table checks: every placed reader resolves once and leaves once
module rga_host_hazard_readers_checker
  import rga_pkg::*;
  import rga_host_hazard_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       lane_reader_read_place_h,
    input reader_t                    lane_reader_read_id_h,
    input logic                       lane_reader_scrub_place_h,
    input logic                       map_haz_resolve_valid_b,
    input haz_resolve_t               map_haz_resolve_b,
    input logic                       map_haz_resolve_valid,
    input logic                       haz_map_resolve_ready,
    input haz_resolve_t               map_haz_resolve,
    input logic                       read_haz_leave_valid,
    input reader_t                    read_haz_leave,
    input logic                       poison_reader_take_h,
    input reader_t                    poison_reader_take_id_h,
    input logic         [READERS-1:0] pending_q,
    input logic         [READERS-1:0] registered_q
);

  read_reader_free_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_reader_read_place_h |-> !pending_q[lane_reader_read_id_h] &&
      !registered_q[lane_reader_read_id_h]);

  read_reader_is_host_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_reader_read_place_h |-> lane_reader_read_id_h < SCRUB_READER);

  scrub_reader_free_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_reader_scrub_place_h |-> !pending_q[SCRUB_READER] && !registered_q[SCRUB_READER]);

  leave_after_take_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      poison_reader_take_h && read_haz_leave_valid |->
      poison_reader_take_id_h != read_haz_leave);

  resolve_pending_b_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      map_haz_resolve_valid_b |-> pending_q[map_haz_resolve_b.reader]);

  resolve_pending_m_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      map_haz_resolve_valid && haz_map_resolve_ready |-> pending_q[map_haz_resolve.reader]);

endmodule
