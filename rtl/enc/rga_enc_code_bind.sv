// Checker binding for rga_enc_code
bind rga_enc_code rga_enc_code_checker code_checker (
    .clk                  (clk),
    .rst_n                (rst_n),
    .lzc_code_done_valid  (lzc_code_done_valid),
    .queue_ready          (queue_ready),
    .queue_count          (queue_count),
    .read_handover        (read_handover),
    .rank_idle            (rank_idle),
    .code_lzc_hist_release(code_lzc_hist_release),
    .code_top_sizes_valid (code_top_sizes_valid)
);
