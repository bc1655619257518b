// Checker bindings for the slab allocator
bind rga_alloc rga_alloc_checker #(
    .SUBS(SUBS)
) alloc_checker (
    .clk(clk),
    .rst_n(rst_n),
    .enc_alloc_req_valid(enc_alloc_req_valid),
    .enc_alloc_req_ready(enc_alloc_req_ready),
    .enc_alloc_req(enc_alloc_req),
    .alloc_enc_grant_valid(alloc_enc_grant_valid),
    .alloc_enc_grant_ready(alloc_enc_grant_ready),
    .alloc_enc_grant(alloc_enc_grant),
    .commit_alloc_free_valid(commit_alloc_free_valid),
    .commit_alloc_free(commit_alloc_free),
    .alloc_chan_read_valid(alloc_chan_read_valid),
    .alloc_chan_read_ready(alloc_chan_read_ready),
    .alloc_chan_write_valid(alloc_chan_write_valid),
    .alloc_chan_write_ready(alloc_chan_write_ready),
    .current_count(current_count),
    .state_q(state_q),
    .node_bad(node_bad),
    .node_fixed(node_fixed)
);

bind rga_alloc_epoch rga_alloc_epoch_checker epoch_checker (
    .clk(clk),
    .rst_n(rst_n),
    .reader_alloc_enter(reader_alloc_enter),
    .reader_alloc_leave(reader_alloc_leave),
    .reader_alloc_leave_epoch(reader_alloc_leave_epoch),
    .current_q(current_q),
    .oldest_q(oldest_q),
    .leave_count(readers_q[reader_alloc_leave_epoch]),
    .enter_count(readers_q[current_q]),
    .epoch_alloc_release_valid(epoch_alloc_release_valid),
    .head_epoch(defer_head.epoch)
);
