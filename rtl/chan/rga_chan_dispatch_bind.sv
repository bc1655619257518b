// Checker bindings for the dispatcher
bind rga_chan_dispatch_pool rga_chan_dispatch_checker #(
    .DECODERS(DECODERS),
    .DECODER_WIDTH(rga_pkg::DECODER_INDEX_WIDTH),
    .QUEUED(QUEUED),
    .SUBS(SUBS),
    .BACKLOG_WIDTH(rga_chan_pkg::BACKLOG_WIDTH),
    .PARK_STRIPES(PARK_STRIPES),
    .PARK_JOBS(PARK_JOBS),
    .PARK_WIDTH(PARK_WIDTH),
    .PARK_JOB_WIDTH(PARK_JOB_WIDTH)
) pool_checker (
    .clk(clk),
    .rst_n(rst_n),
    .pool_disp_valid(pool_disp_valid),
    .pool_disp_ready(pool_disp_ready),
    .pool_disp_decoder(pool_disp_decoder),
    .busy_q(busy_q),
    .queued_q(queued_q),
    .fill_busy_q(fill_busy_q),
    .dec_pool_done(dec_pool_done),
    .take_fill(take_fill),
    .reads_waiting(reads_waiting),
    .starving_q(starving_q),
    .disp_pool_read_valid(disp_pool_read_valid),
    .disp_pool_read_ready(disp_pool_read_ready),
    .disp_pool_fill_valid(disp_pool_fill_valid),
    .disp_pool_fill_ready(disp_pool_fill_ready),
    .entry_backlog_short(sub_go[SUB_INDEX_WIDTH'(pool_disp_entry.sub)]),
    .disp_pool_stripe_valid(disp_pool_stripe_valid),
    .disp_pool_backlog_limit(disp_pool_backlog_limit),
    .backlog_q(backlog_q),
    .park_room_q(park_room_q),
    .park_jobs_q(park_jobs_q)
);

bind rga_chan_dispatch rga_chan_hold_checker #(
    .WIDTH($bits(hold_route_q) + $bits(hold_q))
) hold_checker (
    .clk(clk),
    .rst_n(rst_n),
    .valid(hold_valid_q),
    .ready(stage_load),
    .payload({hold_route_q, hold_q})
);
