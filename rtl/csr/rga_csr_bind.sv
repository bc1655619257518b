// Checker bindings for the register block
bind rga_csr rga_csr_checker csr_checker (
    .clk(clk),
    .rst_n(rst_n),
    .apb_psel(apb_psel),
    .apb_penable(apb_penable),
    .apb_pready(apb_pready),
    .apb_pslverr(apb_pslverr),
    .apb_prdata(apb_prdata),
    .irq(irq),
    .csr_cmd_valid(csr_cmd_valid),
    .cmd_csr_ready(cmd_csr_ready),
    .csr_cmd(csr_cmd),
    .cmd_csr_done(cmd_csr_done),
    .busy_q(busy_q),
    .int_raw_q(int_raw_q),
    .int_enable_q(int_enable_q)
);
