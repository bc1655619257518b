// Trace bindings, built only into the traced top-level testbench
bind rga_top_memory rga_top_memory_trace #(
    .CFG(CFG)
) memory_trace (
    .clk(clk),
    .rst_n(rst_n),
    .now(dispatch.now_q),
    .front_mem_read_valid(front_mem_read_valid),
    .mem_front_read_ready(mem_front_read_ready),
    .front_mem_read(front_mem_read),
    .jobs_disp_req(jobs_disp_req),
    .disp_xbar_lz4_valid(disp_xbar_lz4_valid),
    .disp_xbar_lz4(disp_xbar_lz4),
    .disp_chan_job_valid(disp_chan_job_valid),
    .disp_chan_job_ready(disp_chan_job_ready),
    .disp_chan_job(disp_chan_job),
    .jobs_lzd_valid(jobs_lzd_valid),
    .lzd_jobs_ready(lzd_jobs_ready),
    .jobs_lzd_ticket(jobs_lzd_ticket),
    .mem_front_line_valid(mem_front_line_valid),
    .mem_front_line(mem_front_line)
);

bind rga_top_memory_sub rga_top_memory_sub_trace sub_trace (
    .clk(clk),
    .rst_n(rst_n),
    .sub(SUB),
    .host_load(chan.host_load),
    .host_job(chan.host_job),
    .grant_host(chan.grant_host),
    .grant_write(chan.grant_write),
    .host_cand_valid(chan.host_cand_valid),
    .chan_integ_valid(chan_integ_valid),
    .chan_integ_ready(chan_integ_ready),
    .chan_integ_beat(chan_integ_beat),
    .chan_integ_job(chan_integ_job),
    .integ_beat_valid(integ_beat_valid),
    .integ_beat_ready(integ_beat_ready),
    .integ_beat(integ_beat),
    .integ_beat_route(integ_beat_route)
);

bind rga_host_hazard rga_host_hazard_trace hazard_trace (
    .clk(clk),
    .rst_n(rst_n),
    .host_haz_read_valid(host_haz_read_valid),
    .haz_host_read_ready(haz_host_read_ready),
    .host_haz_read(host_haz_read),
    .read_hit_h(read_hit_h),
    .read_hold_h(read_hold_h),
    .read_drain_h(read_drain_h),
    .any_free_h(any_free_h),
    .read_room_h(pbuf_haz_read_ready && map_haz_read_ready)
);
