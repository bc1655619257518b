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
    .beat_valid(beat_valid),
    .beat_lanes(beat_lanes),
    .block_close(block_close),
    .counting_q(counting_q),
    .active_bank_q(active_bank_q),
    .bank_clean_q(bank_clean_q),
    .close_c2(close_c2),
    .drain_valid(drain_valid),
    .drain_grant(drain_grant)
);

bind rga_lzc_hist rga_lzc_hist_slot_checker hist_slot_checker (
    .clk(clk),
    .rst_n(rst_n),
    .copy_valid_1k(copy_valid_1k),
    .copy_valid_4k(copy_valid_4k),
    .copy_page_1k(copy_page_1k),
    .copy_page_4k(copy_page_4k),
    .slot_held_q(slot_held_q),
    .release_slot_q(release_slot_q),
    .enc_lzc_hist_release(enc_lzc_hist_release)
);
