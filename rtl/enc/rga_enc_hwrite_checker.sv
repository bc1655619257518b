// Header writer: queue room, buffer banks and the header length
module rga_enc_hwrite_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        copy_end,
    input logic        copy_push_ready,
    input logic [ 1:0] copy_count,
    input logic        copy_start,
    input logic [ 1:0] copy_bank,
    input logic        back_active,
    input logic [ 1:0] back_bank,
    input logic        fore_busy,
    input logic [ 1:0] fore_bank,
    input logic        fore_count,
    input logic        rem_push,
    input logic        cl_valid,
    input logic        cl_push_ready,
    input logic [ 1:0] cl_count,
    input logic        cl_page_select,
    input logic [ 2:0] cl_set,
    input logic        desc_page_select,
    input logic [ 2:0] desc_set,
    input logic        bits_valid,
    input logic [12:0] bits,
    input logic [12:0] cl_bits
);

  copy_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) copy_end |-> copy_push_ready);

  cl_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) cl_valid |-> cl_push_ready);

  queue_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) (copy_count <= 2'd2) && (cl_count <= 2'd2));

  // The backward pass hands over only to an idle forward pass queue
  rem_handover_a :
  assert property (@(posedge clk) disable iff (!rst_n) rem_push |-> !fore_count);

  // A set is copied only into a bank that neither pass still reads
  bank_free_a :
  assert property (@(posedge clk) disable iff (!rst_n) copy_start |->
                   !(back_active && (back_bank == copy_bank)) &&
                   !(fore_busy && (fore_bank == copy_bank)));

  // The code-length code and the lengths belong to the same set
  same_set_a :
  assert property (@(posedge clk) disable iff (!rst_n) bits_valid |->
                   (cl_page_select == desc_page_select) && (cl_set == desc_set));

  // The written header has the length the size stage counted
  header_bits_a :
  assert property (@(posedge clk) disable iff (!rst_n) bits_valid |-> (bits == cl_bits));

endmodule
