// rga_top and every unit inside it, each file once
rtl/common/rga_pkg.sv
rtl/common/rga_ram_1rw.sv
rtl/common/rga_ram_1r1w.sv
rtl/common/rga_fifo.sv
rtl/host/rga_host_pkg.sv
rtl/host/rga_host_hazard_pkg.sv
rtl/host/rga_host_pick.sv
rtl/host/rga_host_order.sv
rtl/common/rga_fifo_ram.sv
rtl/host/rga_host_rd.sv
rtl/host/rga_host_wr.sv
rtl/host/rga_host_axi.sv
rtl/host/rga_host_hazard_readers.sv
rtl/host/rga_host_hazard_park.sv
rtl/host/rga_host_hazard_engines.sv
rtl/host/rga_host_hazard_window.sv
rtl/host/rga_host_hazard_release.sv
rtl/host/rga_host_hazard_slots.sv
rtl/host/rga_host_hazard.sv
rtl/pbuf/rga_pbuf_pkg.sv
rtl/pbuf/rga_pbuf_victim.sv
rtl/pbuf/rga_pbuf_offer.sv
rtl/pbuf/rga_pbuf_pick.sv
rtl/pbuf/rga_pbuf_wipe.sv
rtl/pbuf/rga_pbuf_free.sv
rtl/pbuf/rga_pbuf_cmd.sv
rtl/pbuf/rga_pbuf_lines.sv
rtl/pbuf/rga_pbuf_stream.sv
rtl/pbuf/rga_pbuf.sv
rtl/chan/rga_chan_pkg.sv
rtl/map/rga_map_pkg.sv
rtl/integ/rga_integ_table_pkg.sv
rtl/integ/rga_integ_pkg.sv
rtl/map/rga_map_rsenc.sv
rtl/map/rga_map_walker.sv
rtl/map/rga_map_wb.sv
rtl/map/rga_map_scan.sv
rtl/map/rga_map_mshr.sv
rtl/map/rga_map_ways.sv
rtl/map/rga_map_merge.sv
rtl/map/rga_map_select.sv
rtl/map/rga_map.sv
rtl/lzd/rga_lzd_pkg.sv
rtl/csr/rga_csr_pkg.sv
rtl/top/rga_top_pkg.sv
rtl/top/rga_top_front_pkg.sv
rtl/top/rga_top_front_mapq.sv
rtl/top/rga_top_front_ramq.sv
rtl/top/rga_top_front_build.sv
rtl/top/rga_top_front_jobs.sv
rtl/top/rga_top_front_read.sv
rtl/top/rga_top_front_evict.sv
rtl/top/rga_top_front_poison.sv
rtl/top/rga_top_front_cmd.sv
rtl/top/rga_top_front.sv
rtl/lzc/rga_lzc_pkg.sv
rtl/lzc/rga_lzc_first.sv
rtl/lzc/rga_lzc_near.sv
rtl/lzc/rga_lzc_far.sv
rtl/lzc/rga_lzc_cand.sv
rtl/lzc/rga_lzc_parse.sv
rtl/lzc/rga_lzc_shape.sv
rtl/lzc/rga_lzc_out.sv
rtl/lzc/rga_lzc_hist_count.sv
rtl/lzc/rga_lzc_hist.sv
rtl/lzc/rga_lzc.sv
rtl/enc/rga_enc_pkg.sv
rtl/enc/rga_enc_code.sv
rtl/enc/rga_enc_head.sv
rtl/enc/rga_enc_hpack.sv
rtl/enc/rga_enc_hwrite.sv
rtl/enc/rga_enc_huff.sv
rtl/enc/rga_enc_size.sv
rtl/enc/rga_enc_select.sv
rtl/enc/rga_enc_pack.sv
rtl/enc/rga_enc_ring.sv
rtl/enc/rga_enc_dflow.sv
rtl/enc/rga_enc_dcode.sv
rtl/enc/rga_enc_dpack.sv
rtl/enc/rga_enc_serial.sv
rtl/enc/rga_enc.sv
rtl/integ/rga_integ_crc.sv
rtl/integ/rga_integ_rsenc.sv
rtl/integ/rga_integ_wr_stripe.sv
rtl/integ/rga_integ_wr.sv
rtl/top/rga_top_compress_pkg.sv
rtl/top/rga_top_compress_merge.sv
rtl/top/rga_top_compress_stream.sv
rtl/top/rga_top_compress_hold.sv
rtl/top/rga_top_compress_slab.sv
rtl/top/rga_top_compress_lane.sv
rtl/top/rga_top_compress.sv
rtl/lzd/rga_lzd_stream_ram.sv
rtl/lzd/rga_lzd_stream.sv
rtl/lzd/rga_lzd_mark.sv
rtl/lzd/rga_lzd_pick.sv
rtl/lzd/rga_lzd_fetch.sv
rtl/lzd/rga_lzd_parse.sv
rtl/lzd/rga_lzd_seq_queue.sv
rtl/lzd/rga_lzd_sched.sv
rtl/lzd/rga_lzd_lanes.sv
rtl/lzd/rga_lzd_gather.sv
rtl/lzd/rga_lzd_out.sv
rtl/lzd/rga_lzd_restart.sv
rtl/lzd/rga_lzd.sv
rtl/infl/rga_infl_pkg.sv
rtl/infl/rga_infl_bits.sv
rtl/infl/rga_infl_canon.sv
rtl/infl/rga_infl_header.sv
rtl/infl/rga_infl_decode.sv
rtl/infl/rga_infl_literal.sv
rtl/infl/rga_infl_exec.sv
rtl/infl/rga_infl_out.sv
rtl/infl/rga_infl_restart.sv
rtl/infl/rga_infl_lane.sv
rtl/infl/rga_infl.sv
rtl/alloc/rga_alloc_pkg.sv
rtl/alloc/rga_alloc_node.sv
rtl/top/rga_top_memory_pkg.sv
rtl/alloc/rga_alloc_epoch.sv
rtl/alloc/rga_alloc.sv
rtl/chan/rga_chan_dispatch_pool.sv
rtl/chan/rga_chan_dispatch.sv
rtl/chan/rga_chan_expand.sv
rtl/chan/rga_chan_ring.sv
rtl/chan/rga_chan_wq.sv
rtl/chan/rga_chan_ecc_addr.sv
rtl/chan/rga_chan_return.sv
rtl/chan/rga_chan.sv
rtl/integ/rga_integ_crc_check.sv
rtl/integ/rga_integ_rd_pack.sv
rtl/integ/rga_integ_rd_report.sv
rtl/integ/rga_integ_rd.sv
rtl/integ/rga_integ_rsdec_bm.sv
rtl/integ/rga_integ_rsdec_forney.sv
rtl/integ/rga_integ_rsdec.sv
rtl/integ/rga_integ_rsdec_arb.sv
rtl/integ/rga_integ_rsdec_share.sv
rtl/integ/rga_integ_fix_pick.sv
rtl/integ/rga_integ_fix.sv
rtl/top/rga_top_memory_arb.sv
rtl/top/rga_top_memory_jobs.sv
rtl/top/rga_top_memory_raw.sv
rtl/top/rga_top_memory_ecc_buffer.sv
rtl/top/rga_top_memory_ecc_intake.sv
rtl/top/rga_top_memory_ecc_plan.sv
rtl/top/rga_top_memory_ecc_fetch.sv
rtl/top/rga_top_memory_ecc_events.sv
rtl/top/rga_top_memory_ecc.sv
rtl/top/rga_top_memory_deflate.sv
rtl/top/rga_top_memory_sub.sv
rtl/top/rga_top_skid.sv
rtl/top/rga_top_memory_xbar_slot.sv
rtl/top/rga_top_memory_xbar.sv
rtl/top/rga_top_memory_lines.sv
rtl/top/rga_top_memory_poison.sv
rtl/top/rga_top_memory_status.sv
rtl/top/rga_top_memory.sv
rtl/csr/rga_csr_counters.sv
rtl/csr/rga_csr_stats.sv
rtl/csr/rga_csr_log.sv
rtl/csr/rga_csr.sv
rtl/top/rga_top.sv
