// Checker bindings for the subchannel scheduler
bind rga_chan rga_chan_checker chan_checker (
    .clk(clk),
    .rst_n(rst_n),
    .stripe_cmd_valid(stripe_cmd_valid),
    .stripe_cmd_ready(stripe_cmd_ready),
    .stripe_cmd(stripe_cmd),
    .stripe_cmd_wdata(stripe_cmd_wdata),
    .cmd_push(cmd_push),
    .cmd_in(cmd_in),
    .cmd_room(cmd_room),
    .wq_valid(wq_valid),
    .wq_addr(wq_addr),
    .grant_err(grant_err),
    .grant_meta(grant_meta),
    .grant_host(grant_host),
    .grant_bulk(grant_bulk),
    .grant_write(grant_write),
    .err_ok(err_ok),
    .meta_ok(meta_ok),
    .host_ok(host_ok),
    .wq_out_valid(wq_out_valid),
    .arb_state_q(arb_state_q),
    .batch_q(batch_q),
    .disp_chan_job_valid(disp_chan_job_valid),
    .disp_chan_job_ready(disp_chan_job_ready),
    .integ_chan_ecc_valid(integ_chan_ecc_valid),
    .integ_chan_ecc_ready(integ_chan_ecc_ready),
    .integ_chan_ecc_req(integ_chan_ecc_req),
    .disp_chan_job(disp_chan_job),
    .chan_integ_valid(chan_integ_valid),
    .chan_integ_ready(chan_integ_ready),
    .chan_integ_beat(chan_integ_beat),
    .chan_integ_job(chan_integ_job),
    .chan_integ_ecc_valid(chan_integ_ecc_valid),
    .chan_integ_ecc_ready(chan_integ_ecc_ready),
    .chan_integ_ecc_beat(chan_integ_ecc_beat),
    .chan_integ_ecc_job(chan_integ_ecc_job),
    .chan_map_rsp_valid(chan_map_rsp_valid),
    .chan_map_rsp_ready(chan_map_rsp_ready),
    .chan_map_rsp(chan_map_rsp),
    .chan_alloc_rsp_valid(chan_alloc_rsp_valid),
    .chan_alloc_rsp_ready(chan_alloc_rsp_ready),
    .chan_alloc_rsp(chan_alloc_rsp)
);

bind rga_chan_ring rga_chan_ring_checker #(
    .SLOTS(SLOTS),
    .SLOT_WIDTH(SLOT_WIDTH),
    .COUNT_WIDTH(COUNT_WIDTH)
) ring_checker (
    .clk(clk),
    .rst_n(rst_n),
    .arb_ring_take(arb_ring_take),
    .ring_arb_slot_free(ring_arb_slot_free),
    .port_ring_rsp_valid(port_ring_rsp_valid),
    .port_ring_rsp_slot(port_ring_rsp_slot),
    .read_q(read_q),
    .used_q(used_q),
    .arrived_q(arrived_q),
    .read_pending_q(read_pending_q),
    .out_in_ready(out_in_ready),
    .ram_read(ram_read),
    .job_out_valid(job_out_valid),
    .ring_out_valid(ring_out_valid),
    .ring_out_ready(ring_out_ready),
    .ring_out_flags({ring_out_beat.first, ring_out_beat.last})
);

bind rga_chan_wq rga_chan_wq_checker #(
    .DEPTH(DEPTH),
    .COUNT_WIDTH(COUNT_WIDTH)
) wq_checker (
    .clk(clk),
    .rst_n(rst_n),
    .total_q(total_q),
    .unsent_q(unsent_q),
    .unfetched_q(unfetched_q),
    .valid_q(valid_q),
    .fetch_pending_q(fetch_pending_q),
    .stage_in_ready(stage_in_ready),
    .src_wq_valid(src_wq_valid),
    .src_wq_ready(src_wq_ready),
    .port_wq_accept(port_wq_accept)
);

bind rga_chan_return rga_chan_return_checker return_checker (
    .clk(clk),
    .rst_n(rst_n),
    .chan_integ_valid(chan_integ_valid),
    .chan_integ_ready(chan_integ_ready),
    .chan_integ_beat(chan_integ_beat),
    .chan_integ_job(chan_integ_job),
    .merge_q(merge_q),
    .merge_sel(merge_sel),
    .host_out_valid(host_out_valid),
    .host_busy(host_busy),
    .bulk_out_whole(bulk_out_whole),
    .bulk_slot_free(return_arb_bulk_free),
    .meta_out_valid(meta_out_valid),
    .meta_out_beat(meta_out_beat),
    .stripe_rsp_valid(stripe_rsp_valid),
    .stripe_rsp(stripe_rsp)
);
