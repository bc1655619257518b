// Checker bindings for rga_fifo_ram
bind rga_fifo_ram rga_fifo_checker #(
    .DEPTH(DEPTH),
    .COUNT_WIDTH(COUNT_WIDTH)
) queue_checker (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .fifo_count(fifo_count)
);

bind rga_fifo_ram rga_fifo_ram_checker #(
    .COUNT_WIDTH(COUNT_WIDTH)
) queue_order_checker (
    .clk(clk),
    .rst_n(rst_n),
    .out_valid(out_valid),
    .fifo_count(fifo_count),
    .head_count_q(head_count_q),
    .read_pending_q(read_pending_q),
    .ram_count_q(ram_count_q)
);
