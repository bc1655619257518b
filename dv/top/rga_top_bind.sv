// Port rules on rga_top
bind rga_top rga_top_port_checker u_port_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_axi_awid(s_axi_awid),
    .s_axi_awvalid(s_axi_awvalid),
    .s_axi_awready(s_axi_awready),
    .s_axi_wvalid(s_axi_wvalid),
    .s_axi_wready(s_axi_wready),
    .s_axi_arid(s_axi_arid),
    .s_axi_arvalid(s_axi_arvalid),
    .s_axi_arready(s_axi_arready),
    .s_axi_bid(s_axi_bid),
    .s_axi_bresp(s_axi_bresp),
    .s_axi_bvalid(s_axi_bvalid),
    .s_axi_bready(s_axi_bready),
    .s_axi_rid(s_axi_rid),
    .s_axi_rdata(s_axi_rdata),
    .s_axi_rresp(s_axi_rresp),
    .s_axi_rlast(s_axi_rlast),
    .s_axi_rvalid(s_axi_rvalid),
    .s_axi_rready(s_axi_rready),
    .apb_psel(apb_psel),
    .apb_penable(apb_penable),
    .apb_pready(apb_pready),
    .apb_prdata(apb_prdata),
    .apb_pslverr(apb_pslverr),
    .irq(irq)
);

// The formal set's checkers, run at the top level as well
bind rga_host_hazard rga_host_hazard_order_checker u_order_checker (
    .clk(clk),
    .rst_n(rst_n),
    .host_haz_read_valid(host_haz_read_valid),
    .haz_host_read_ready(haz_host_read_ready),
    .host_haz_read(host_haz_read),
    .host_haz_write_valid(host_haz_write_valid),
    .haz_host_write_ready(haz_host_write_ready),
    .host_haz_write(host_haz_write),
    .pbuf_haz_victim_valid(pbuf_haz_victim_valid),
    .haz_pbuf_victim_ready(haz_pbuf_victim_ready),
    .pbuf_haz_victim(pbuf_haz_victim),
    .commit_haz_valid(commit_haz_valid),
    .haz_commit_ready(haz_commit_ready),
    .commit_haz(commit_haz),
    .csr_haz_zero_valid(csr_haz_zero_valid),
    .haz_csr_zero_ready(haz_csr_zero_ready),
    .csr_haz_zero_page(csr_haz_zero_page),
    .integ_haz_poison_valid(integ_haz_poison_valid),
    .haz_integ_poison_ready(haz_integ_poison_ready),
    .integ_haz_poison(integ_haz_poison),
    .chan_haz_scrub_valid(chan_haz_scrub_valid),
    .haz_chan_scrub_ready(haz_chan_scrub_ready),
    .chan_haz_scrub_page(chan_haz_scrub_page),
    .haz_pipe_op_valid_a(haz_pipe_op_valid_a),
    .haz_pipe_op_a(haz_pipe_op_a),
    .map_haz_resolve_valid_b(map_haz_resolve_valid_b),
    .map_haz_resolve_b(map_haz_resolve_b),
    .map_haz_resolve_valid(map_haz_resolve_valid),
    .haz_map_resolve_ready(haz_map_resolve_ready),
    .map_haz_resolve(map_haz_resolve)
);

bind rga_integ_rd rga_integ_rd_fetch_checker u_fetch_checker (
    .clk(clk),
    .rst_n(rst_n),
    .integ_chan_ecc_valid(integ_chan_ecc_valid),
    .integ_chan_ecc_ready(integ_chan_ecc_ready),
    .integ_chan_ecc(integ_chan_ecc),
    .integ_csr_log_valid(integ_csr_log_valid),
    .integ_csr_log(integ_csr_log)
);

// Page-buffer half of same-page order, watching the line of each write
// that starts a watch
bind rga_pbuf rga_pbuf_order_checker u_order_checker (
    .clk(clk),
    .rst_n(rst_n),
    .checker_watch_take(haz_pbuf_write_valid && pbuf_haz_write_ready),
    .checker_watch_page(haz_pbuf_write.page),
    .checker_watch_line(haz_pbuf_write.line),
    .checker_watch_byte(6'd0),
    .top_pbuf_clear(top_pbuf_clear),
    .cmd_pbuf_invalidate_start(cmd_pbuf_invalidate_start),
    .haz_pbuf_read_valid(haz_pbuf_read_valid),
    .pbuf_haz_read_ready(pbuf_haz_read_ready),
    .haz_pbuf_read(haz_pbuf_read),
    .pbuf_haz_rsp_valid_c_q(pbuf_haz_rsp_valid_c_q),
    .pbuf_haz_rsp_c_q(pbuf_haz_rsp_c_q),
    .haz_pbuf_write_valid(haz_pbuf_write_valid),
    .pbuf_haz_write_ready(pbuf_haz_write_ready),
    .haz_pbuf_write(haz_pbuf_write),
    .host_pbuf_wbuf_data(host_pbuf_wbuf_data),
    .haz_pbuf_op_valid(haz_pbuf_op_valid),
    .pbuf_haz_op_ready(pbuf_haz_op_ready),
    .haz_pbuf_op(haz_pbuf_op),
    .pbuf_haz_victim_valid(pbuf_haz_victim_valid),
    .haz_pbuf_victim_ready(haz_pbuf_victim_ready),
    .pbuf_haz_victim(pbuf_haz_victim)
);

// Slab ownership, watching the first stripe granted after reset or init
bind rga_alloc rga_alloc_own_checker #(
    .CFG(CFG)
) u_own_checker (
    .clk(clk),
    .rst_n(rst_n),
    .checker_watch_take(alloc_enc_grant_valid && alloc_enc_grant_ready && alloc_enc_grant.granted),
    .checker_watch_sub(alloc_enc_grant.sub),
    .checker_watch_addr(alloc_enc_grant.start_stripe),
    .csr_alloc_init(csr_alloc_init),
    .csr_alloc_base(csr_alloc_base),
    .csr_alloc_limit(csr_alloc_limit),
    .alloc_enc_grant_valid(alloc_enc_grant_valid),
    .alloc_enc_grant_ready(alloc_enc_grant_ready),
    .alloc_enc_grant(alloc_enc_grant),
    .commit_alloc_free_valid(commit_alloc_free_valid),
    .commit_alloc_free_ready(commit_alloc_free_ready),
    .commit_alloc_free(commit_alloc_free),
    .reader_alloc_enter(reader_alloc_enter),
    .alloc_reader_epoch(alloc_reader_epoch),
    .reader_alloc_leave(reader_alloc_leave),
    .reader_alloc_leave_epoch(reader_alloc_leave_epoch)
);

// Mode rule and stored chunk sizes of every eviction, at each encoder
bind rga_enc rga_top_mode_monitor u_mode_monitor (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .top_select_valid      (top_select_valid),
    .top_select_ready      (top_select_ready),
    .top_select_job        (slot_job_q[select_slot_q]),
    .top_select_zero       (slot_zero_q[select_slot_q]),
    .top_select_poison     (slot_poison_q[select_slot_q]),
    .top_select_size_4k    (slot_size_4k_q[select_slot_q]),
    .top_select_size_1k    (slot_size_1k_q[select_slot_q]),
    .deflate_select_sizes  (deflate_select_sizes),
    .csr_enc_mu_blk        (csr_enc_mu_blk),
    .csr_enc_mu_huff       (csr_enc_mu_huff),
    .csr_enc_phi           (csr_enc_phi),
    .csr_enc_seg_log2      (csr_enc_seg_log2),
    .csr_enc_deflate_enable(csr_enc_deflate_enable),
    .select_top_valid      (select_top_valid),
    .select_top_choice     (select_top_choice),
    .enc_integ_commit_valid(enc_integ_commit_valid),
    .enc_integ_commit_ready(enc_integ_commit_ready),
    .enc_integ_commit      (enc_integ_commit),
    .enc_integ_chunk_valid (enc_integ_chunk_valid),
    .enc_integ_chunk_ready (enc_integ_chunk_ready),
    .enc_integ_chunk       (enc_integ_chunk)
);
