// Checker bindings for the compression cluster
bind rga_top_compress rga_top_compress_checker #(
    .COMPRESSORS(COMPRESSORS),
    .SUBS       (SUBS)
) compress_checker (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .comp_top_idle            (comp_top_idle),
    .comp_csr_withdrawn       (comp_csr_withdrawn),
    .comp_front_line_ready    (comp_front_line_ready),
    .comp_front_commit_valid  (comp_front_commit_valid),
    .front_comp_commit_ready  (front_comp_commit_ready),
    .comp_front_commit        (comp_front_commit),
    .comp_front_withdraw_valid(comp_front_withdraw_valid),
    .front_comp_withdraw_ready(front_comp_withdraw_ready),
    .comp_front_withdraw      (comp_front_withdraw),
    .comp_mem_slab_valid      (comp_mem_slab_valid),
    .mem_comp_slab_ready      (mem_comp_slab_ready),
    .comp_mem_slab            (comp_mem_slab),
    .comp_mem_grant_ready     (comp_mem_grant_ready),
    .comp_mem_write_valid     (comp_mem_write_valid),
    .mem_comp_write_ready     (mem_comp_write_ready),
    .comp_mem_write           (comp_mem_write)
);

bind rga_top_compress_lane rga_top_compress_lane_checker lane_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .front_lane_line_valid  (front_lane_line_valid),
    .lane_front_line_ready  (lane_front_line_ready),
    .front_lane_line        (front_lane_line),
    .lzc_enc_beat_valid     (lzc_enc_beat_valid),
    .lzc_enc_beat           (lzc_enc_beat),
    .lzc_enc_side           (lzc_enc_side),
    .adapt_enc_job_valid    (adapt_enc_job_valid),
    .enc_adapt_job_ready    (enc_adapt_job_ready),
    .adapt_enc_beat_valid   (adapt_enc_beat_valid),
    .enc_adapt_beat_ready   (enc_adapt_beat_ready),
    .stream_enc_poison_valid(stream_enc_poison_valid),
    .stream_enc_poison      (stream_enc_poison),
    .page_enter             (page_enter),
    .page_commit            (page_commit),
    .page_withdraw          (page_withdraw),
    .pages_q                (pages_q)
);

bind rga_top_compress_hold rga_top_compress_hold_checker hold_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .hold_enc_room(hold_enc_room),
    .enc_hold_push(enc_hold_push),
    .entry_hit    (entry_hit),
    .entry_done_q (entry_done_q),
    .entry_valid_q(entry_valid_q)
);

bind rga_top_compress_slab rga_top_compress_slab_checker #(
    .COMPRESSORS(COMPRESSORS)
) slab_checker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .enc_slab_request_valid(enc_slab_request_valid),
    .slab_enc_request_ready(slab_enc_request_ready),
    .slab_enc_grant_valid  (slab_enc_grant_valid),
    .mem_comp_grant_valid  (mem_comp_grant_valid),
    .comp_mem_grant_ready  (comp_mem_grant_ready)
);
