// Code construction: set queue room and stage handover
module rga_enc_code_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       lzc_code_done_valid,
    input logic       queue_ready,
    input logic [3:0] queue_count,
    input logic       read_handover,
    input logic       rank_idle,
    input logic       code_lzc_hist_release,
    input logic       code_top_sizes_valid
);

  // The compressor holds at most two pages of sets, so the queue never fills
  queue_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) lzc_code_done_valid |-> queue_ready);

  queue_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= 4'd10);

  handover_to_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n) read_handover |-> rank_idle);

  release_on_handover_a :
  assert property (@(posedge clk) disable iff (!rst_n) code_lzc_hist_release |-> read_handover);

  sizes_once_a :
  assert property (@(posedge clk) disable iff (!rst_n) code_top_sizes_valid |=> !code_top_sizes_valid);

endmodule
