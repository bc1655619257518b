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
    .size_1k_top_chunk      (size_1k_top_chunk)
);

bind rga_enc_serial rga_enc_serial_checker serial_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .pack_ring_valid      (pack_ring_valid),
    .scan_enable          (scan_enable),
    .pack_ring_count      (pack_ring_count),
    .head_count           (head_count),
    .beat_count           (beat_count),
    .enc_integ_chunk_valid(enc_integ_chunk_valid),
    .head_sent_q          (head_sent_q)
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
    .cl_load              (valid_p4 && last_p4),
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

bind rga_enc_hwrite rga_enc_hwrite_checker hwrite_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .copy_end        (copy_end),
    .copy_push_ready (copy_push_ready),
    .copy_count      (copy_count),
    .copy_start      (code_write_lengths_valid && copy_first),
    .copy_bank       (copy_bank_q),
    .back_active     (back_active_q),
    .back_bank       (back_desc_q.bank),
    .fore_busy       (fore_state_q != FORE_IDLE),
    .fore_bank       (fore_desc_q.bank),
    .fore_count      (fore_count),
    .rem_push        (back_valid_b1 && back_last_b1),
    .cl_valid        (head_write_cl_valid),
    .cl_push_ready   (cl_push_ready),
    .cl_count        (cl_count),
    .cl_page_select  (fore_cl_q.page_select),
    .cl_set          (fore_cl_q.set),
    .desc_page_select(fore_desc_q.ring[0]),
    .desc_set        (fore_desc_q.set),
    .bits_valid      (write_store_bits_valid),
    .bits            (write_store_bits),
    .cl_bits         (fore_cl_q.bits)
);

bind rga_enc_serial rga_enc_deflate_checker deflate_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .order_push           (page_start && serial_scans),
    .order_push_ready     (order_push_ready),
    .order_count          (order_count),
    .deflate_issue        (issue && issue_deflate),
    .deflate_chunk_issue  (deflate_chunk_issue),
    .pack_top_room        (pack_top_room),
    .flow_scan_table_ready(flow_scan_table_ready)
);

bind rga_enc_dflow rga_enc_dflow_checker dflow_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .load_issue      (load_issue),
    .loads_issued_q  (loads_issued_q),
    .loads_done_q    (loads_done_q),
    .chunks_started_q(chunks_started_q),
    .chunks_done_q   (chunks_done_q)
);

bind rga_enc_dpack rga_enc_dpack_checker dpack_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .dcode_pack_valid(dcode_pack_valid),
    .item_count_q    (item_count_q),
    .credit_q        (credit_q),
    .chunk_count     (chunk_count),
    .seed_push       (read_seed_r1),
    .seed_push_ready (seed_push_ready),
    .info_push_ready (info_push_ready),
    .hword_push      (read_word_r1),
    .hword_push_ready(hword_push_ready),
    .body_count      (body_count)
);
