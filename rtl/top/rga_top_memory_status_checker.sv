// Status checks: CRC logs never find their queue full
module rga_top_memory_status_checker #(
    parameter int unsigned SUBS = 2
) (
    input logic            clk,
    input logic            rst_n,
    input logic            integ_csr_log_valid[SUBS],
    input logic [SUBS-1:0] log_room
);

  for (genvar sub = 0; sub < SUBS; sub++) begin : g_sub
    logic log_valid;

    assign log_valid = integ_csr_log_valid[sub];

    log_room_a :
    assert property (@(posedge clk) disable iff (!rst_n) log_valid |-> log_room[sub]);
  end

endmodule
