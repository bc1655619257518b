// Walk-step checks on the LZ4 decoder token marker
bind rga_lzd_mark rga_lzd_mark_walk_checker mark_walk_checker (
    .clk(clk),
    .rst_n(rst_n),
    .table_valid_tb(table_valid_tb),
    .table_same_tb(table_same_tb),
    .target_window(target_window),
    .mark_stream_slot(mark_stream_slot),
    .window_mk(window_mk),
    .ahead_mk(ahead_mk),
    .pick_mark_window(pick_mark_window)
);
