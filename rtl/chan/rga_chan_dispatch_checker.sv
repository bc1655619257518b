// Decoder pool checks
module rga_chan_dispatch_checker #(
    parameter int unsigned DECODERS = 2,
    parameter int unsigned DECODER_WIDTH = 4
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     pool_disp_valid,
    input logic                     pool_disp_ready,
    input logic [DECODER_WIDTH-1:0] pool_disp_decoder,
    input logic [     DECODERS-1:0] busy_q,
    input logic [     DECODERS-1:0] dec_pool_done,
    input logic                     take_fill,
    input logic                     reads_waiting,
    input logic                     starving_q,
    input logic                     disp_pool_read_valid,
    input logic                     disp_pool_read_ready,
    input logic                     disp_pool_fill_valid,
    input logic                     disp_pool_fill_ready
);

  assign_to_free_decoder_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      pool_disp_valid |-> (busy_q & (DECODERS'(1) << pool_disp_decoder)) == '0);

  done_from_busy_decoder_a :
  assert property (@(posedge clk) disable iff (!rst_n) (dec_pool_done & ~busy_q) == '0);

  // A fill passes a waiting read only when it is starving
  fill_yields_to_reads_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      pool_disp_valid && take_fill && reads_waiting |-> starving_q);

  read_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      disp_pool_read_valid && !disp_pool_read_ready |=> disp_pool_read_valid);

  fill_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      disp_pool_fill_valid && !disp_pool_fill_ready |=> disp_pool_fill_valid);

  offer_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      pool_disp_valid && !pool_disp_ready && !$past(
      !rst_n
  ) |=> pool_disp_valid);

endmodule
