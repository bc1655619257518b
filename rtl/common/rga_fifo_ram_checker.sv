// Checks of rga_fifo_ram beyond those of rga_fifo
module rga_fifo_ram_checker #(
    parameter int unsigned COUNT_WIDTH = 8
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   out_valid,
    input logic [COUNT_WIDTH-1:0] fifo_count,
    input logic [            1:0] head_count_q,
    input logic                   read_pending_q,
    input logic [COUNT_WIDTH-1:0] ram_count_q
);

  // Like rga_fifo, a queue that holds an entry shows it
  nonempty_valid_a :
  assert property (@(posedge clk) disable iff (!rst_n) (fifo_count != '0) |-> out_valid);

  // While the RAM holds entries the two head slots are full or being filled
  heads_primed_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ram_count_q != '0) |-> (32'(head_count_q) + 32'(read_pending_q) == 2));

endmodule
