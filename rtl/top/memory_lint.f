-f rtl/top/memory.f
-f rtl/common/common_sva.f
rtl/common/rga_fifo_ram_checker.sv
rtl/common/rga_fifo_ram_bind.sv
rtl/integ/rga_integ_crc.sv
rtl/integ/rga_integ_rsenc.sv
rtl/integ/rga_integ_wr_stripe.sv
rtl/integ/rga_integ_wr.sv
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
rtl/integ/rga_integ_wr_checker.sv
rtl/integ/rga_integ_rsenc_checker.sv
rtl/integ/rga_integ_rd_checker.sv
rtl/integ/rga_integ_rsdec_checker.sv
rtl/integ/rga_integ_rsdec_share_checker.sv
rtl/integ/rga_integ_fix_checker.sv
rtl/integ/rga_integ_bind.sv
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
