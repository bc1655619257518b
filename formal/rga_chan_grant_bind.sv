// Read-grant bound checker on every rga_chan
bind rga_chan rga_chan_grant_checker grant_checker (
    .clk(clk),
    .rst_n(rst_n),
    .arb_state_q(arb_state_q),
    .batch_q(batch_q),
    .cmd_room(cmd_room),
    .err_ok(err_ok),
    .meta_ok(meta_ok),
    .host_ok(host_ok),
    .grant_host(grant_host)
);
