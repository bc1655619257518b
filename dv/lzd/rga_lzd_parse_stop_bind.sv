// Parser stop checks on the LZ4 decoder parser
bind rga_lzd_parse rga_lzd_parse_stop_checker parse_stop_checker (
    .clk(clk),
    .rst_n(rst_n),
    .job_parse_clear(job_parse_clear),
    .job_parse_stop(job_parse_stop),
    .restart_parse_load(restart_parse_load),
    .parse_queue_push_f(parse_queue_push_f),
    .parse_queue_entry_f(parse_queue_entry_f),
    .parse_queue_close_f(parse_queue_close_f),
    .parse_queue_close_error_f(parse_queue_close_data_f.error)
);
