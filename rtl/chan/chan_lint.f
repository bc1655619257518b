-f rtl/chan/chan.f
-f rtl/common/common_sva.f
rtl/chan/rga_chan_hold_checker.sv
rtl/chan/rga_chan_checker.sv
rtl/chan/rga_chan_ring_checker.sv
rtl/chan/rga_chan_wq_checker.sv
rtl/chan/rga_chan_return_checker.sv
rtl/chan/rga_chan_bind.sv
