// rga_top with the checkers of every unit inside it
-f rtl/top/top.f
rtl/common/rga_fifo_checker.sv
rtl/common/rga_common_bind.sv
rtl/host/rga_host_rd_checker.sv
rtl/host/rga_host_wr_checker.sv
rtl/host/rga_host_order_checker.sv
rtl/common/rga_fifo_ram_checker.sv
rtl/common/rga_fifo_ram_bind.sv
rtl/host/rga_host_bind.sv
rtl/host/rga_host_hazard_checker.sv
rtl/host/rga_host_hazard_readers_checker.sv
rtl/host/rga_host_hazard_park_checker.sv
rtl/host/rga_host_hazard_bind.sv
rtl/pbuf/rga_pbuf_checker.sv
rtl/pbuf/rga_pbuf_stream_checker.sv
rtl/pbuf/rga_pbuf_cmd_checker.sv
rtl/pbuf/rga_pbuf_bind.sv
rtl/map/rga_map_checker.sv
rtl/map/rga_map_walker_checker.sv
rtl/map/rga_map_wb_checker.sv
rtl/map/rga_map_scan_checker.sv
rtl/map/rga_map_bind.sv
rtl/top/rga_top_front_checker.sv
rtl/top/rga_top_front_poison_checker.sv
rtl/top/rga_top_front_queue_checker.sv
rtl/top/rga_top_front_bind.sv
rtl/lzc/rga_lzc_checker.sv
rtl/lzc/rga_lzc_out_checker.sv
rtl/lzc/rga_lzc_parse_checker.sv
rtl/lzc/rga_lzc_hist_checker.sv
rtl/lzc/rga_lzc_hist_slot_checker.sv
rtl/lzc/rga_lzc_bind.sv
rtl/enc/rga_enc_checker.sv
rtl/enc/rga_enc_serial_checker.sv
rtl/enc/rga_enc_ring_checker.sv
rtl/enc/rga_enc_code_checker.sv
rtl/enc/rga_enc_head_checker.sv
rtl/enc/rga_enc_huff_checker.sv
rtl/enc/rga_enc_hwrite_checker.sv
rtl/enc/rga_enc_deflate_checker.sv
rtl/enc/rga_enc_dflow_checker.sv
rtl/enc/rga_enc_dpack_checker.sv
rtl/enc/rga_enc_bind.sv
rtl/enc/rga_enc_code_bind.sv
rtl/integ/rga_integ_wr_checker.sv
rtl/integ/rga_integ_rsenc_checker.sv
rtl/integ/rga_integ_rd_checker.sv
rtl/integ/rga_integ_rsdec_checker.sv
rtl/integ/rga_integ_rsdec_share_checker.sv
rtl/integ/rga_integ_fix_checker.sv
rtl/integ/rga_integ_bind.sv
rtl/top/rga_top_compress_checker.sv
rtl/top/rga_top_compress_lane_checker.sv
rtl/top/rga_top_compress_hold_checker.sv
rtl/top/rga_top_compress_slab_checker.sv
rtl/top/rga_top_compress_bind.sv
rtl/alloc/rga_alloc_checker.sv
rtl/alloc/rga_alloc_epoch_checker.sv
rtl/alloc/rga_alloc_bind.sv
rtl/chan/rga_chan_hold_checker.sv
rtl/chan/rga_chan_checker.sv
rtl/chan/rga_chan_ring_checker.sv
rtl/chan/rga_chan_wq_checker.sv
rtl/chan/rga_chan_return_checker.sv
rtl/chan/rga_chan_bind.sv
rtl/chan/rga_chan_dispatch_checker.sv
rtl/chan/rga_chan_dispatch_bind.sv
rtl/lzd/rga_lzd_checker.sv
rtl/lzd/rga_lzd_bind.sv
rtl/infl/rga_infl_lane_checker.sv
rtl/infl/rga_infl_bind.sv
rtl/top/rga_top_memory_checker.sv
rtl/top/rga_top_memory_sub_checker.sv
rtl/top/rga_top_memory_jobs_checker.sv
rtl/top/rga_top_memory_raw_checker.sv
rtl/top/rga_top_memory_status_checker.sv
rtl/top/rga_top_memory_ecc_checker.sv
rtl/top/rga_top_memory_ecc_stream_checker.sv
rtl/top/rga_top_memory_poison_checker.sv
rtl/top/rga_top_skid_checker.sv
rtl/top/rga_top_memory_xbar_slot_checker.sv
rtl/top/rga_top_memory_bind.sv
rtl/integ/rga_integ_fix_bind.sv
rtl/csr/rga_csr_checker.sv
rtl/csr/rga_csr_bind.sv
