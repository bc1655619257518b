// Checker bindings for the shared building blocks
bind rga_fifo rga_fifo_checker #(
    .DEPTH(DEPTH),
    .COUNT_WIDTH(COUNT_WIDTH)
) fifo_checker (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .fifo_count(fifo_count)
);
