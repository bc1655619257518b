// Checker bindings for the host front end
bind rga_host_rd rga_host_rd_checker #(
    .COUNT_WIDTH(COUNT_WIDTH)
) rd_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_axi_arready(s_axi_arready),
    .s_axi_rid(s_axi_rid),
    .s_axi_rdata(s_axi_rdata),
    .s_axi_rresp(s_axi_rresp),
    .s_axi_rlast(s_axi_rlast),
    .s_axi_rvalid(s_axi_rvalid),
    .s_axi_rready(s_axi_rready),
    .host_haz_read_valid(host_haz_read_valid),
    .haz_host_read_ready(haz_host_read_ready),
    .host_haz_read(host_haz_read),
    .haz_host_frame_valid(haz_host_frame_valid),
    .haz_host_frame(haz_host_frame),
    .haz_host_resolve_valid(haz_host_resolve_valid),
    .haz_host_resolve_tag(haz_host_resolve_tag),
    .dec_host_line_valid(dec_host_line_valid),
    .dec_host_line(dec_host_line),
    .outstanding_q(outstanding_q),
    .fresh_q(fresh_q),
    .free_count(free_count),
    .free_pop(free_pop),
    .free_out_valid(free_out_valid),
    .ar_valid_s1_q(ar_valid_s1_q),
    .to_hazard_s1(to_hazard_s1),
    .req_in_ready(req_in_ready),
    .issue_valid_s2_q(issue_valid_s2_q),
    .r_in_ready(r_in_ready),
    .alloc_index_s1(alloc_index_s1),
    .issue_valid(issue_valid),
    .issue_index(issue_index),
    .free_push(free_push),
    .free_index(r_out.index)
);

bind rga_host_wr rga_host_wr_checker #(
    .COUNT_WIDTH(COUNT_WIDTH)
) wr_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_axi_bid(s_axi_bid),
    .s_axi_bresp(s_axi_bresp),
    .s_axi_bvalid(s_axi_bvalid),
    .s_axi_bready(s_axi_bready),
    .host_haz_write_valid(host_haz_write_valid),
    .haz_host_write_ready(haz_host_write_ready),
    .host_haz_write(host_haz_write),
    .outstanding_q(outstanding_q),
    .fresh_q(fresh_q),
    .free_count(free_count),
    .pair_count(pair_count),
    .join_count(join_count),
    .free_pop(free_pop),
    .free_out_valid(free_out_valid),
    .pair_push(pair_push),
    .pair_in_ready(pair_in_ready),
    .join_aw(join_aw),
    .join_w(join_w),
    .join_in_ready(join_in_ready),
    .issue_valid_s2_q(issue_valid_s2_q),
    .b_in_ready(b_in_ready),
    .pbuf_host_done_valid(pbuf_host_done_valid),
    .pbuf_host_done(pbuf_host_done),
    .rd_wr_wait_valid(rd_wr_wait_valid),
    .rd_wr_wait_seq(rd_wr_wait_seq),
    .form_seq(form_q.seq),
    .open_q(open_q),
    .alloc(alloc)
);

bind rga_host_order rga_host_order_checker #(
    .TRACKERS(TRACKERS),
    .INDEX_WIDTH(INDEX_WIDTH)
) order_checker (
    .clk(clk),
    .rst_n(rst_n),
    .pending_q(pending_q),
    .head_q(head_now),
    .complete_q(complete_q),
    .alloc_order_valid(alloc_order_valid),
    .alloc_order_index(alloc_order_index),
    .order_resp_valid(order_resp_valid),
    .order_resp_index(order_resp_index),
    .resp_order_enable(resp_order_enable)
);
