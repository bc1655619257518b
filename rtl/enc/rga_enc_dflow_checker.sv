// Deflate chunk flow: table banks and chunk counters
module rga_enc_dflow_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       load_issue,
    input logic [2:0] loads_issued_q,
    input logic [2:0] loads_done_q,
    input logic [2:0] chunks_started_q,
    input logic [2:0] chunks_done_q
);

  // A bank is loaded only once the chunk that used it has been coded
  bank_free_a :
  assert property (@(posedge clk) disable iff (!rst_n) load_issue |->
                   ((loads_issued_q - chunks_done_q) < 3'd2));

  // Loads finish in order and chunks start only on finished loads
  counter_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ((loads_issued_q - loads_done_q) <= 3'd1) &&
                   ((loads_done_q - chunks_started_q) <= 3'd2) &&
                   ((chunks_started_q - chunks_done_q) <= 3'd2));

endmodule
