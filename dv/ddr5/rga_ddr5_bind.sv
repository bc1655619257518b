// Stripe port checks on every DDR5 model instance
bind rga_ddr5_model rga_ddr5_checker u_ddr5_checker (
    .clk(clk),
    .rst_n(rst_n),
    .stripe_cmd_valid(stripe_cmd_valid),
    .stripe_cmd_ready(stripe_cmd_ready),
    .stripe_cmd(stripe_cmd),
    .stripe_rsp_valid(stripe_rsp_valid),
    .stripe_rsp(stripe_rsp),
    .latency_cycles(latency_cycles)
);
