// Map cache assertions: handshakes, hazard stalls, MSHR and write-back rules
module rga_map_checker
  import rga_pkg::*;
  import rga_chan_pkg::*;
  import rga_map_pkg::*;
#(
    parameter int unsigned SET_BITS = 10,
    parameter int unsigned DATA_ADDR_WIDTH = 14
) (
    input logic clk,
    input logic rst_n,

    input logic     haz_map_req_valid,
    input logic     map_haz_req_ready,
    input map_req_t haz_map_req,
    input logic     map_haz_result_valid,
    input logic     init_active_q,

    input logic [MAP_MSHRS-1:0] walk_issued,

    input logic                               tag_read,
    input logic                               tag_write,
    input logic         [       SET_BITS-1:0] tag_read_set,
    input logic         [       SET_BITS-1:0] tag_write_set,
    input logic                               data_read,
    input logic                               data_write,
    input logic         [DATA_ADDR_WIDTH-1:0] data_read_addr,
    input logic         [DATA_ADDR_WIDTH-1:0] data_write_addr,
    input logic                               replay_in_b,
    input logic                               hit_b,
    input logic         [      MAP_MSHRS-1:0] mshr_valid_q,
    input logic         [      MAP_MSHRS-1:0] mshr_walk_q,
    input line_number_t [      MAP_MSHRS-1:0] mshr_line_q,
    input logic         [    MAP_WAITERS-1:0] waiter_valid_q,
    input logic         [   MAP_WB_DEPTH-1:0] wb_map_valid,
    input line_number_t [   MAP_WB_DEPTH-1:0] wb_map_line,
    input logic                               install_queue_push,
    input mshr_t                              install_queue_push_mshr,
    input logic                               fill_valid,
    input logic                               fill_ready,
    input mshr_t                              fill_mshr
);

  // Request handshake
  req_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      haz_map_req_valid && !map_haz_req_ready |=> haz_map_req_valid && $stable(
      haz_map_req
  ));

  no_accept_in_init_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_active_q |-> !map_haz_req_ready && !map_haz_result_valid);

  // Reads never pass a write-back of the same line
  logic read_meets_wb;

  always_comb begin
    read_meets_wb = 1'b0;
    for (int mshr = 0; mshr < MAP_MSHRS; mshr++) begin
      for (int entry = 0; entry < MAP_WB_DEPTH; entry++) begin
        if (walk_issued[mshr] && wb_map_valid[entry] && (wb_map_line[entry] == mshr_line_q[mshr])) begin
          read_meets_wb = 1'b1;
        end
      end
    end
  end

  read_after_write_back_a :
  assert property (@(posedge clk) disable iff (!rst_n) !read_meets_wb);

  // The same-set stall stands in for forwarding
  tag_no_collision_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      tag_read && tag_write && !init_active_q |-> tag_read_set != tag_write_set);

  data_no_collision_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      data_read && data_write |->
      data_read_addr[DATA_ADDR_WIDTH-1-:SET_BITS] != data_write_addr[DATA_ADDR_WIDTH-1-:SET_BITS]);

  replay_hits_a :
  assert property (@(posedge clk) disable iff (!rst_n) replay_in_b |-> hit_b);

  // One MSHR per line, each with at least one waiter
  logic mshr_duplicate;

  always_comb begin
    mshr_duplicate = 1'b0;
    for (int first = 0; first < MAP_MSHRS; first++) begin
      for (int second = first + 1; second < MAP_MSHRS; second++) begin
        if (mshr_valid_q[first] && mshr_valid_q[second] &&
            (mshr_line_q[first] == mshr_line_q[second])) begin
          mshr_duplicate = 1'b1;
        end
      end
    end
  end

  mshr_unique_a :
  assert property (@(posedge clk) disable iff (!rst_n) !mshr_duplicate);

  mshr_has_waiter_a :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      waiter_valid_q
  ) >= $countones(
      mshr_valid_q
  ));

  walk_needs_mshr_a :
  assert property (@(posedge clk) disable iff (!rst_n) (mshr_walk_q & ~mshr_valid_q) == '0);

  install_for_live_mshr_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      install_queue_push |-> mshr_valid_q[install_queue_push_mshr]);

  fill_after_issue_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_valid && fill_ready |-> mshr_valid_q[fill_mshr] && !mshr_walk_q[fill_mshr]);

endmodule
