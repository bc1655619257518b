// Checker binding for the Deflate decoder lanes
bind rga_infl_lane rga_infl_lane_checker lane_checker (
    .clk(clk),
    .rst_n(rst_n),
    .disp_lane_job_valid(disp_lane_job_valid),
    .lane_disp_job_ready(lane_disp_job_ready),
    .disp_lane_job(disp_lane_job),
    .integ_lane_beat_valid(integ_lane_beat_valid),
    .lane_integ_beat_ready(lane_integ_beat_ready),
    .integ_lane_beat(integ_lane_beat),
    .lane_host_line_valid(lane_host_line_valid),
    .host_lane_line_ready(host_lane_line_ready),
    .lane_host_line(lane_host_line),
    .lane_pbuf_fill_valid(lane_pbuf_fill_valid),
    .pbuf_lane_fill_ready(pbuf_lane_fill_ready),
    .lane_pbuf_fill(lane_pbuf_fill),
    .job_active(job_active),
    .job_kind(job.kind),
    .decode_queue_push_d1(decode_queue_push_d1),
    .queue_push_ready(queue_push_ready),
    .header_bits_consume(header_bits_consume),
    .decode_bits_consume(decode_bits_consume),
    .bits_avail(bits_avail)
);
