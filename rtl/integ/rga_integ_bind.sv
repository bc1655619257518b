// Checker bindings for the integrity unit
bind rga_integ_wr rga_integ_wr_checker wr_checker (
    .clk(clk),
    .rst_n(rst_n),
    .enc_integ_commit_valid(enc_integ_commit_valid),
    .enc_integ_commit_ready(enc_integ_commit_ready),
    .enc_integ_commit(enc_integ_commit),
    .expanded_len(expanded_len),
    .enc_integ_chunk_valid(enc_integ_chunk_valid),
    .enc_integ_chunk_ready(enc_integ_chunk_ready),
    .enc_integ_chunk(enc_integ_chunk),
    .integ_chan_write_valid(integ_chan_write_valid),
    .integ_chan_write_ready(integ_chan_write_ready),
    .integ_chan_write(integ_chan_write),
    .chunk_left_q(chunk_left_q),
    .piece_count_data(piece_count_data),
    .codeword_valid(codeword_valid),
    .codeword_ready(codeword_ready),
    .codewords_q(codewords_q),
    .pack_fill_q(pack_fill_q),
    .codeword_index_q(codeword_index_q),
    .flush_phase(phase_q == WR_FLUSH)
);

bind rga_integ_rsenc rga_integ_rsenc_checker rsenc_checker (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .valid_s0(valid_s0),
    .valid_s1(valid_s1)
);

bind rga_integ_rd rga_integ_rd_checker rd_checker (
    .clk(clk),
    .rst_n(rst_n),
    .chan_integ_beat_valid(chan_integ_beat_valid),
    .beat_fifo_in_ready(chan_integ_beat_ready),
    .job_pop(job_pop),
    .job(job),
    .ecc_push(ecc_push),
    .ecc_fifo_in_ready(ecc_fifo_in_ready),
    .status_push(status_push),
    .status_fifo_in_ready(status_fifo_in_ready),
    .check_valid(check_valid),
    .verdict_fifo_in_ready(verdict_fifo_in_ready),
    .integ_dec_beat_valid(integ_dec_beat_valid),
    .integ_dec_beat_ready(integ_dec_beat_ready),
    .integ_dec_beat(integ_dec_beat),
    .integ_chan_ecc_valid(integ_chan_ecc_valid),
    .integ_chan_ecc_ready(integ_chan_ecc_ready),
    .integ_chan_ecc(integ_chan_ecc),
    .integ_dispatch_status_valid(integ_dispatch_status_valid),
    .integ_dispatch_status_ready(integ_dispatch_status_ready),
    .beat_pop(beat_pop),
    .beat(beat),
    .unit_phase(phase_q == RD_UNIT),
    .piece_job_end(piece_job_end),
    .units_open_q(units_open_q),
    .ecc_take(ecc_take),
    .check_pass(check_pass),
    .check_resend(check_meta.pass.resend),
    .ecc_room_q(ecc_room_q),
    .ecc_fifo_count(ecc_fifo_count),
    .check_out_valid(check_out_valid),
    .second_take(second_take),
    .first_seg_end(first_seg_end),
    .first_has_data(first_data != '0)
);

bind rga_integ_rsdec rga_integ_rsdec_checker rsdec_checker (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .out_valid(out_valid),
    .out_status(out_status),
    .out_count(out_count),
    .out_device_valid(out_device_valid),
    .out_device(out_device)
);

bind rga_integ_rsdec_share rga_integ_rsdec_share_checker #(
    .REQUESTERS(REQUESTERS),
    .PASS_CODEWORDS(PASS_CODEWORDS)
) rsdec_share_checker (
    .clk(clk),
    .rst_n(rst_n),
    .user_rsdec_valid(user_rsdec_valid),
    .rsdec_user_ready(rsdec_user_ready),
    .rsdec_user_valid(rsdec_user_valid),
    .slot_valid_q(slot_valid_q),
    .slot_grant(slot_grant)
);
