// Header size: bank and step overlap, join order
module rga_enc_head_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       cl_load,
    input logic       cl_idle,
    input logic       cl_push,
    input logic       head_push_ready,
    input logic       code_head_sizes_valid,
    input logic       body_push_ready,
    input logic [2:0] head_count,
    input logic [2:0] body_count,
    input logic       join_take,
    input logic       head_out_page_select,
    input logic [2:0] head_out_set,
    input logic       body_out_page_select,
    input logic [2:0] body_out_set
);

  // The code-length steps finish before the next set's counts are in
  steps_free_a :
  assert property (@(posedge clk) disable iff (!rst_n) cl_load |-> cl_idle);

  head_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) cl_push |-> head_push_ready);

  body_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) code_head_sizes_valid |-> body_push_ready);

  join_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) (head_count <= 3'd2) && (body_count <= 3'd2));

  // Header and body of one set meet at the join
  join_same_set_a :
  assert property (@(posedge clk) disable iff (!rst_n) join_take |->
                   (head_out_page_select == body_out_page_select) &&
                   (head_out_set == body_out_set));

endmodule
