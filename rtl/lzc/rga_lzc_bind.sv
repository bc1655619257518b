// Checker bindings for rga_lzc
bind rga_lzc rga_lzc_checker lzc_checker (
    .clk(clk),
    .rst_n(rst_n),
    .pbuf_lzc_job_valid(pbuf_lzc_job_valid),
    .pbuf_lzc_job_ready(pbuf_lzc_job_ready),
    .pbuf_lzc_job(pbuf_lzc_job),
    .pbuf_lzc_line_valid(pbuf_lzc_line_valid),
    .pbuf_lzc_line_ready(pbuf_lzc_line_ready),
    .pbuf_lzc_line(pbuf_lzc_line),
    .lzc_enc_beat_valid(lzc_enc_beat_valid),
    .lzc_enc_beat_ready(lzc_enc_beat_ready),
    .lzc_enc_beat(lzc_enc_beat),
    .lzc_enc_side(lzc_enc_side),
    .in_flight(in_flight),
    .out_count(out_count),
    .job_count(job_count),
    .pages_open(pages_open),
    .line_count(line_count),
    .beat_admit(beat_admit),
    .pipe_advance(pipe_advance)
);

bind rga_lzc_out rga_lzc_out_checker out_checker (
    .clk(clk),
    .rst_n(rst_n),
    .out_read_issue(out_read_issue),
    .read_pending(read_pending),
    .skid_ready(skid_ready),
    .job_valid(job_valid),
    .buffer_write(buffer_write),
    .out_count(out_count),
    .pending_4k(pending_4k),
    .pending_1k(pending_1k)
);

bind rga_lzc_parse rga_lzc_parse_checker #(
    .BLOCK_BYTES(BLOCK_BYTES)
) parse_checker (
    .clk(clk),
    .rst_n(rst_n),
    .pipe_advance(pipe_advance),
    .beat_valid_s11(beat_valid_s11),
    .beat_info_s11(beat_info_s11),
    .carry_idle_s11(carry_idle_s11),
    .events_s12(events_s12)
);

bind rga_lzc_hist_count rga_lzc_hist_checker hist_checker (
    .clk(clk),
    .rst_n(rst_n),
    .block_close(block_close),
    .drain_valid(drain_valid)
);
