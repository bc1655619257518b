// Checker bindings of the front-end cluster
bind rga_top_front rga_top_front_checker #(
    .S(S)
) front_checker (
    .clk(clk),
    .rst_n(rst_n),
    .front_mem_read_valid(front_mem_read_valid),
    .mem_front_read_ready(mem_front_read_ready),
    .front_mem_read(front_mem_read),
    .front_mem_free_valid(front_mem_free_valid),
    .mem_front_free_ready(mem_front_free_ready),
    .front_mem_free(front_mem_free),
    .front_mem_meta_write_valid(front_mem_meta_write_valid),
    .mem_front_meta_write_ready(mem_front_meta_write_ready),
    .front_mem_meta_write(front_mem_meta_write),
    .front_comp_commit_ready(front_comp_commit_ready),
    .front_mem_reader_enter(front_mem_reader_enter),
    .front_mem_reader_leave(front_mem_reader_leave),
    .cmd_csr_ready(cmd_csr_ready),
    .cmd_csr_done(cmd_csr_done),
    .cmd_top_block(cmd_top_block),
    .cmd_evict_block(cmd_evict_block),
    .host_top_busy(host_top_busy),
    .front_mem_alloc_init(front_mem_alloc_init),
    .op_write_a(op_write_a),
    .pbuf_write_ready_a(pbuf_write_ready_a),
    .op_pbuf_a(op_pbuf_a),
    .pbuf_op_ready_a(pbuf_op_ready_a),
    .haz_read_valid_a(haz_read_valid_a),
    .haz_read_a(haz_read_a),
    .haz_op_valid_a(haz_op_valid_a),
    .haz_op_a(haz_op_a)
);

bind rga_top_front_ramq rga_top_front_queue_checker #(
    .DEPTH(DEPTH),
    .COUNT_WIDTH(COUNT_WIDTH)
) ramq_checker (
    .clk(clk),
    .rst_n(rst_n),
    .push(in_valid),
    .pop(pop),
    .count(queue_count),
    .head_valid(head_in_valid),
    .head_ready(head_in_ready)
);

bind rga_top_front_mapq rga_top_front_queue_checker #(
    .DEPTH(rga_top_front_pkg::MAP_QUEUE_DEPTH),
    .COUNT_WIDTH(COUNT_WIDTH)
) mapq_checker (
    .clk(clk),
    .rst_n(rst_n),
    .push(store_read || store_op),
    .pop(pop && !direct),
    .count(count_q + COUNT_WIDTH'(store_read && store_op)),
    .head_valid(1'b1),
    .head_ready(1'b1)
);

bind rga_top_front_poison rga_top_front_poison_checker poison_checker (
    .clk(clk),
    .rst_n(rst_n),
    .mem_poison_valid(mem_poison_valid),
    .poison_mem_ready(poison_mem_ready),
    .mem_poison(mem_poison),
    .lookup_valid_q(lookup_valid_q),
    .keep_q(keep_q),
    .queue_ready(queue_ready),
    .poison_haz_valid(poison_haz_valid),
    .haz_poison_ready(haz_poison_ready),
    .poison_haz(poison_haz)
);
