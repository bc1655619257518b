// Segment correction checker, bound apart because only the unit lists hold the block
bind rga_integ_fix rga_integ_fix_checker fix_checker (
    .clk(clk),
    .rst_n(rst_n),
    .path_fix_req_valid(path_fix_req_valid),
    .path_fix_req_ready(path_fix_req_ready),
    .path_fix_req(path_fix_req),
    .path_fix_codeword_valid(path_fix_codeword_valid),
    .path_fix_codeword_ready(path_fix_codeword_ready),
    .fix_path_beat_valid(fix_path_beat_valid),
    .fix_path_beat_ready(fix_path_beat_ready),
    .fix_path_beat(fix_path_beat),
    .inflight_q(inflight_q),
    .out_push(out_push),
    .out_ready(out_ready)
);
