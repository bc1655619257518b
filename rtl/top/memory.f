-f rtl/lzd/lzd.f
rtl/common/rga_fifo_ram.sv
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
rtl/chan/rga_chan_pkg.sv
rtl/integ/rga_integ_table_pkg.sv
rtl/integ/rga_integ_pkg.sv
rtl/alloc/rga_alloc_pkg.sv
rtl/csr/rga_csr_pkg.sv
rtl/top/rga_top_pkg.sv
rtl/top/rga_top_memory_pkg.sv
rtl/alloc/rga_alloc_node.sv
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
