// Histogram page slots: copies one at a time, release only of a held slot
module rga_lzc_hist_slot_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       copy_valid_1k,
    input logic       copy_valid_4k,
    input logic       copy_page_1k,
    input logic       copy_page_4k,
    input logic [1:0] slot_held_q,
    input logic       release_slot_q,
    input logic       enc_lzc_hist_release
);

  one_copy_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(copy_valid_1k && copy_valid_4k));

  no_copy_into_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(copy_valid_1k && slot_held_q[copy_page_1k]) && !(copy_valid_4k && slot_held_q[copy_page_4k]));

  release_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      enc_lzc_hist_release |-> slot_held_q[release_slot_q]);

endmodule
