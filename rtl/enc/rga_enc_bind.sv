// Checker binding for the encoder
bind rga_enc rga_enc_checker enc_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .lzc_enc_job_valid      (lzc_enc_job_valid),
    .lzc_enc_job_ready      (lzc_enc_job_ready),
    .lzc_enc_job            (lzc_enc_job),
    .lzc_enc_beat_valid     (lzc_enc_beat_valid),
    .lzc_enc_beat_ready     (lzc_enc_beat_ready),
    .lzc_enc_beat           (lzc_enc_beat),
    .lzc_enc_page_end       (lzc_enc_page_end),
    .rx_beat_q              (rx_beat_q),
    .enc_alloc_req_valid    (enc_alloc_req_valid),
    .enc_alloc_req_ready    (enc_alloc_req_ready),
    .enc_alloc_req          (enc_alloc_req),
    .alloc_enc_grant_valid  (alloc_enc_grant_valid),
    .alloc_enc_grant_ready  (alloc_enc_grant_ready),
    .alloc_enc_grant        (alloc_enc_grant),
    .enc_pbuf_withdraw_valid(enc_pbuf_withdraw_valid),
    .enc_pbuf_withdraw_ready(enc_pbuf_withdraw_ready),
    .enc_pbuf_withdraw_job  (enc_pbuf_withdraw_job),
    .enc_integ_commit_valid (enc_integ_commit_valid),
    .enc_integ_commit_ready (enc_integ_commit_ready),
    .enc_integ_commit       (enc_integ_commit),
    .enc_integ_poison       (enc_integ_poison),
    .enc_integ_chunk_valid  (enc_integ_chunk_valid),
    .enc_integ_chunk_ready  (enc_integ_chunk_ready),
    .enc_integ_chunk        (enc_integ_chunk),
    .top_select_valid       (top_select_valid),
    .top_select_ready       (top_select_ready),
    .size_4k_top_valid      (size_4k_top_valid),
    .size_4k_top_chunk      (size_4k_top_chunk),
    .size_1k_top_valid      (size_1k_top_valid),
    .size_1k_top_chunk      (size_1k_top_chunk),
    .pack_ring_valid        (pack_ring_valid),
    .scan_enable            (scan_enable),
    .pack_ring_count        (pack_ring_count),
    .head_count             (head_count),
    .beat_count             (beat_count),
    .head_sent_q            (head_sent_q)
);

bind rga_enc_ring rga_enc_ring_checker ring_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .push          (push),
    .pop           (pop),
    .fill          (fill),
    .end_push      (end_push),
    .end_in_ready  (end_in_ready),
    .end_valid     (end_valid),
    .end_distance  (end_distance),
    .beat_count    (beat_count),
    .ring_out_valid(ring_out_valid)
);

bind rga_enc_head rga_enc_head_checker head_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .cl_load              (valid_p3 && last_p3),
    .cl_idle              (cl_state_q == CL_IDLE),
    .cl_push              (cl_state_q == CL_PUSH),
    .head_push_ready      (head_push_ready),
    .code_head_sizes_valid(code_head_sizes_valid),
    .body_push_ready      (body_push_ready),
    .head_count           (head_count),
    .body_count           (body_count),
    .join_take            (join_take),
    .head_out_page_select (head_out.id.page_select),
    .head_out_set         (head_out.id.set),
    .body_out_page_select (body_out.page_select),
    .body_out_set         (body_out.set)
);

bind rga_enc_huff rga_enc_huff_checker huff_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .page_complete(page_complete),
    .queue_ready  (queue_ready),
    .queue_count  (queue_count)
);
