// Checker binding for the page buffer
bind rga_pbuf rga_pbuf_checker #(
    .FRAMES(FRAMES),
    .STREAMS(STREAMS),
    .FRAME_BITS(FRAME_BITS),
    .FREE_COUNT_WIDTH(FREE_COUNT_WIDTH)
) pbuf_checker (
    .clk(clk),
    .rst_n(rst_n),
    .haz_pbuf_read_valid(haz_pbuf_read_valid),
    .pbuf_haz_read_ready(pbuf_haz_read_ready),
    .haz_pbuf_read(haz_pbuf_read),
    .pbuf_haz_rsp_valid_c_q(pbuf_haz_rsp_valid_c_q),
    .haz_pbuf_write_valid(haz_pbuf_write_valid),
    .pbuf_haz_write_ready(pbuf_haz_write_ready),
    .pbuf_haz_frame_ready(pbuf_haz_frame_ready),
    .top_pbuf_clear(top_pbuf_clear),
    .pbuf_host_done_valid_c_q(pbuf_host_done_valid_c_q),
    .fill_pbuf_valid(fill_pbuf_valid),
    .pbuf_fill_ready(pbuf_fill_ready),
    .fill_pbuf_line(fill_pbuf_line),
    .pbuf_lzc_valid(pbuf_lzc_valid),
    .lzc_pbuf_ready(lzc_pbuf_ready),
    .pbuf_lzc_line(pbuf_lzc_line),
    .pbuf_haz_victim_valid(pbuf_haz_victim_valid),
    .haz_pbuf_victim_ready(haz_pbuf_victim_ready),
    .pbuf_haz_victim(pbuf_haz_victim),
    .read_go_a(read_go_a),
    .write_go_a(write_go_a),
    .fill_go_a(fill_go_a),
    .stream_go_a(stream_go_a),
    .stream_line_a(stream_line_a),
    .haz_pbuf_write(haz_pbuf_write),
    .write_frame_a(write_frame_a),
    .write_alloc_a(write_alloc_a),
    .commit_a(commit_a),
    .withdraw_a(withdraw_a),
    .fill_done_a(fill_done_a),
    .op_drop_a(op_drop_a),
    .op_go_a(op_go_a),
    .haz_pbuf_op_valid(haz_pbuf_op_valid),
    .haz_pbuf_op(haz_pbuf_op),
    .op_frame_a(op_frame_a),
    .victim_drop_go(victim_drop_go),
    .victim_evict_go(victim_evict_go),
    .victim_frame(victim_frame),
    .tag_valid_q(tag_valid_q),
    .tag_page_q(tag_page_q),
    .phase_q(phase_q),
    .free_q(free_q),
    .wipe_q(wipe_q),
    .wipe_busy(wipe_busy),
    .reserve_valid_q(reserve_valid_q),
    .reserve_frame_q(reserve_frame_q),
    .spare_valid_q(spare_valid_q),
    .spare_frame_q(spare_frame_q),
    .queue_pick_valid_q(queue_pick_valid_q),
    .queue_pick_q(queue_pick_q),
    .free_count_q(free_count_q),
    .dirty_q(dirty_q),
    .clean_count_q(clean_count_q),
    .evicting_count_q(evicting_count_q)
);

bind rga_pbuf_cmd rga_pbuf_cmd_checker #(
    .FRAMES(FRAMES),
    .FRAME_BITS(FRAME_BITS)
) cmd_checker (
    .clk(clk),
    .rst_n(rst_n),
    .cmd_pbuf_flush_start(cmd_pbuf_flush_start),
    .cmd_pbuf_invalidate_start(cmd_pbuf_invalidate_start),
    .pbuf_cmd_flush_busy(pbuf_cmd_flush_busy),
    .pbuf_cmd_invalidate_busy(pbuf_cmd_invalidate_busy),
    .frame_cmd_drop_ok(frame_cmd_drop_ok),
    .cmd_offer_valid(cmd_offer_valid),
    .cmd_offer_frame(cmd_offer_frame),
    .offer_cmd_taken(offer_cmd_taken),
    .pending_q(pending_q),
    .owned_q(owned_q)
);

bind rga_pbuf_stream rga_pbuf_stream_checker #(
    .STREAMS(STREAMS)
) stream_checker (
    .clk(clk),
    .rst_n(rst_n),
    .stream_in_valid(stream_in_valid),
    .stream_in_ready(stream_in_ready)
);
