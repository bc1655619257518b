// Checker bindings for the memory-side cluster
bind rga_top_memory rga_top_memory_checker #(
    .CFG(CFG)
) memory_checker (
    .clk(clk),
    .rst_n(rst_n),
    .mem_front_fill_valid(mem_front_fill_valid),
    .front_mem_fill_ready(front_mem_fill_ready),
    .mem_front_fill(mem_front_fill),
    .mem_comp_grant_valid(mem_comp_grant_valid),
    .comp_mem_grant_ready(comp_mem_grant_ready),
    .mem_comp_grant(mem_comp_grant),
    .mem_front_poison_valid(mem_front_poison_valid),
    .front_mem_poison_ready(front_mem_poison_ready),
    .mem_front_poison(mem_front_poison),
    .mem_front_meta_rsp_valid(mem_front_meta_rsp_valid),
    .front_mem_meta_rsp_ready(front_mem_meta_rsp_ready),
    .mem_front_meta_rsp(mem_front_meta_rsp),
    .jobs_disp_valid(jobs_disp_valid),
    .disp_jobs_ready(disp_jobs_ready),
    .jobs_disp_req(jobs_disp_req),
    .sub_xbar_beat_valid(sub_xbar_beat_valid),
    .sub_xbar_beat_route(sub_xbar_beat_route),
    .source_host_valid(source_host_valid),
    .host_source_ready(host_source_ready),
    .source_host_line(source_host_line),
    .source_fill_valid(source_fill_valid),
    .fill_source_ready(fill_source_ready),
    .source_fill_line(source_fill_line),
    .jobs_lzd_valid(jobs_lzd_valid),
    .lzd_jobs_ready(lzd_jobs_ready),
    .jobs_lzd_job(jobs_lzd_job),
    .jobs_lzd_open(jobs_lzd_open),
    .jobs_lzd_ticket(jobs_lzd_ticket),
    .xbar_lzd_beat_valid(xbar_lzd_beat_valid),
    .lzd_xbar_beat_ready(lzd_xbar_beat_ready)
);

bind rga_top_memory_jobs rga_top_memory_jobs_checker #(
    .LZ4_SLOTS(LZ4_SLOTS)
) jobs_checker (
    .clk(clk),
    .rst_n(rst_n),
    .front_mem_read_valid(front_mem_read_valid),
    .mem_front_read_ready(mem_front_read_ready),
    .free_q(free_q),
    .release_mask(release_mask),
    .next_valid_q(next_valid_q),
    .next_q(next_q),
    .disp_xbar_lz4_valid(disp_xbar_lz4_valid),
    .disp_xbar_lz4(disp_xbar_lz4),
    .lzd_next_valid_q(lzd_next_valid_q)
);

bind rga_top_memory_raw rga_top_memory_raw_checker raw_checker (
    .clk(clk),
    .rst_n(rst_n),
    .beat_take(beat_take),
    .integ_raw_beat(integ_raw_beat),
    .out_in_valid(out_in_valid),
    .out_in_ready(out_in_ready),
    .release_valid(job_valid_q[release_sel_q]),
    .release_host(release_job.host),
    .release_closed(release_job.closed),
    .release_written(release_job.written),
    .release_end(release_job.release_end),
    .used(used_q),
    .resend_start(resend_take && integ_raw_beat.restart),
    .resend_found(resend_hit[0] || resend_hit[1]),
    .resend_due(job_q[resend_sel].resend_due),
    .resend_open(resend_open_q),
    .resend_same(job_q[resend_sel_q].ticket == ticket_t'(integ_raw_beat_route.tag))
);

bind rga_top_memory_status rga_top_memory_status_checker #(
    .SUBS(SUBS)
) status_checker (
    .clk(clk),
    .rst_n(rst_n),
    .integ_csr_log_valid(log_push),
    .log_room(log_room)
);

bind rga_top_memory_sub rga_top_memory_ecc_checker ecc_checker (
    .clk(clk),
    .rst_n(rst_n),
    .integ_csr_log_valid(crc_log_valid),
    .integ_ecc_fetch_valid(integ_ecc_fetch_valid),
    .ecc_integ_fetch_ready(ecc_integ_fetch_ready),
    .integ_ecc_fetch(integ_ecc_fetch),
    .ecc_chan_req_valid(ecc_chan_req_valid),
    .chan_ecc_req_ready(chan_ecc_req_ready),
    .ecc_chan_req(ecc_chan_req),
    .ecc_chan_req_legacy(ecc_chan_req_legacy),
    .chan_ecc_beat_valid(chan_ecc_beat_valid),
    .ecc_chan_beat_ready(ecc_chan_beat_ready),
    .chan_ecc_beat(chan_ecc_beat),
    .chan_ecc_job(chan_ecc_job),
    .stripe_cmd_valid(stripe_cmd_valid),
    .stripe_cmd_ready(stripe_cmd_ready),
    .stripe_cmd(stripe_cmd),
    .sub_top_idle(sub_top_idle)
);

bind rga_top_memory_ecc rga_top_memory_ecc_stream_checker stream_checker (
    .clk(clk),
    .rst_n(rst_n),
    .gather_valid_q(gather_valid_q),
    .codeword_in_ready(codeword_in_ready),
    .resend_valid_q(resend_valid_q),
    .resend_in_ready(resend_in_ready)
);

bind rga_top_memory_xbar_slot rga_top_memory_xbar_slot_checker #(
    .BEATS_HELD(BEATS_HELD),
    .BEAT_COUNT_WIDTH(BEAT_COUNT_WIDTH)
) slot_checker (
    .clk(clk),
    .rst_n(rst_n),
    .jobs_slot_open(jobs_slot_open),
    .slot_dec_beat_valid(slot_dec_beat_valid),
    .dec_slot_beat_ready(dec_slot_beat_ready),
    .xbar_slot_verdict_valid(xbar_slot_verdict_valid),
    .verdict_in_ready(verdict_in_ready),
    .verdict_head_valid(verdict_head_valid),
    .beats_ahead(beats_ahead)
);

bind rga_top_skid rga_top_skid_checker #(
    .WIDTH($bits(data_t))
) skid_checker (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .in_data(in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data(out_data),
    .main_valid_q(main_valid_q),
    .skid_valid_q(skid_valid_q)
);

bind rga_top_memory_sub rga_top_memory_sub_checker sub_checker (
    .clk(clk),
    .rst_n(rst_n),
    .link_job_valid(link_job_valid),
    .link_job_ready(link_job_ready),
    .src_job(src_job),
    .link_beat_valid(link_beat_valid),
    .link_beat_ready(link_beat_ready),
    .src_beat(src_beat),
    .integ_beat_valid(integ_beat_valid),
    .integ_beat_ready(integ_beat_ready),
    .integ_beat(integ_beat),
    .integ_beat_route(integ_beat_route),
    .chan_wait(chan_wait),
    .chan_to_park(chan_to_park),
    .park_in_ready(park_in_ready),
    .chan_park_new(chan_park_new),
    .chan_integ_job(chan_integ_job)
);

bind rga_top_memory_poison rga_top_memory_poison_checker #(
    .CFG(CFG)
) poison_checker (
    .clk(clk),
    .rst_n(rst_n),
    .jobs_poison_accept(jobs_poison_accept),
    .jobs_poison_ticket(jobs_poison_ticket),
    .ecc_top_poison_valid(ecc_top_poison_valid),
    .top_ecc_poison_ready(top_ecc_poison_ready),
    .ecc_top_poison(ecc_top_poison),
    .mem_front_poison_valid(mem_front_poison_valid),
    .front_mem_poison_ready(front_mem_poison_ready),
    .mem_front_poison(mem_front_poison),
    .slot_full_q(slot_full_q),
    .offer_sub_q(offer_sub_q)
);
