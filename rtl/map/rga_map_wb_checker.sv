// Write-back buffer assertions
module rga_map_wb_checker
  import rga_pkg::*;
  import rga_map_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic         [MAP_WB_DEPTH-1:0] wb_map_valid,
    input logic         [MAP_WB_DEPTH-1:0] sent_q,
    input line_number_t [MAP_WB_DEPTH-1:0] wb_map_line,
    input logic                            map_wb_reserve,
    input wb_index_t                       map_wb_reserve_index,
    input logic                            send_valid,
    input logic                            wb_walk_write_valid,
    input logic                            walk_wb_write_ready,
    input wb_index_t                       send_index
);

  logic sent_duplicate;

  always_comb begin
    sent_duplicate = 1'b0;
    for (int first = 0; first < MAP_WB_DEPTH; first++) begin
      for (int second = first + 1; second < MAP_WB_DEPTH; second++) begin
        if (wb_map_valid[first] && wb_map_valid[second] && sent_q[first] && sent_q[second] &&
            (wb_map_line[first] == wb_map_line[second])) begin
          sent_duplicate = 1'b1;
        end
      end
    end
  end

  // One write of a line at a time in the subchannel
  one_sent_per_line_a :
  assert property (@(posedge clk) disable iff (!rst_n) !sent_duplicate);

  reserve_free_entry_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      map_wb_reserve |-> !wb_map_valid[map_wb_reserve_index]);

  // An offer stays until taken, unless a lookup takes the line back first
  // and the entry is dropped at the head
  send_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_walk_write_valid && !walk_wb_write_ready |=> send_valid && $stable(
      send_index
  ));

endmodule
