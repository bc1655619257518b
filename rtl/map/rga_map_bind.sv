// Checker binding for the map cache
bind rga_map rga_map_checker #(
    .SET_BITS(SET_BITS),
    .DATA_ADDR_WIDTH(DATA_ADDR_WIDTH)
) map_checker (
    .clk(clk),
    .rst_n(rst_n),
    .haz_map_req_valid(haz_map_req_valid),
    .map_haz_req_ready(map_haz_req_ready),
    .haz_map_req(haz_map_req),
    .map_haz_result_valid(map_haz_result_valid),
    .init_active_q(init_active_q),
    .walk_issued(walk_issued),
    .tag_read(tag_read),
    .tag_write(tag_write),
    .tag_read_set(tag_read_set),
    .tag_write_set(tag_write_set),
    .data_read(data_read),
    .data_write(data_write),
    .data_read_addr(data_read_addr),
    .data_write_addr(data_write_addr),
    .replay_in_b(valid_b && (op_b.source == MAP_SOURCE_REPLAY)),
    .hit_b(hit_b),
    .mshr_valid_q(mshr_valid_q),
    .mshr_walk_q(mshr_walk_q),
    .mshr_line_q(mshr_line_q),
    .waiter_valid_q(waiter_valid_q),
    .wb_map_valid(wb_map_valid),
    .wb_map_line(wb_map_line),
    .install_queue_push(install_queue_push),
    .install_queue_push_mshr(install_queue_push_mshr),
    .fill_valid(fill_valid),
    .fill_ready(fill_ready),
    .fill_mshr(fill_mshr)
);

bind rga_map_walker rga_map_walker_checker #(
    .SUBS(SUBS)
) walker_checker (
    .clk(clk),
    .rst_n(rst_n),
    .read_valid_q(read_valid_q),
    .read_ready(read_ready),
    .read_offer_q(read_offer_q),
    .write_valid_s2(write_valid_s2),
    .write_ready_s2(write_ready_s2),
    .write_stripe_s2(write_stripe_s2),
    .walk_map_fill_valid(walk_map_fill_valid),
    .map_walk_fill_ready(map_walk_fill_ready),
    .walk_map_fill_mshr(walk_map_fill_mshr)
);

bind rga_map_wb rga_map_wb_checker wb_checker (
    .clk(clk),
    .rst_n(rst_n),
    .wb_map_valid(wb_map_valid),
    .sent_q(sent_q),
    .wb_map_line(wb_map_line),
    .map_wb_reserve(map_wb_reserve),
    .map_wb_reserve_index(map_wb_reserve_index),
    .send_valid(send_valid),
    .wb_walk_write_valid(wb_walk_write_valid),
    .walk_wb_write_ready(walk_wb_write_ready),
    .send_index(send_index)
);

bind rga_map_scan rga_map_scan_checker scan_checker (
    .clk(clk),
    .rst_n(rst_n),
    .top_scan_start(top_scan_start),
    .scan_top_busy(scan_top_busy),
    .scan_map_valid(scan_map_valid),
    .map_scan_go(map_scan_go),
    .map_scan_again(map_scan_again),
    .retry_room(retry_room)
);
