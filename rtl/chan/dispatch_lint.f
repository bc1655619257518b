-f rtl/chan/dispatch.f
-f rtl/common/common_sva.f
rtl/chan/rga_chan_hold_checker.sv
rtl/chan/rga_chan_dispatch_checker.sv
rtl/chan/rga_chan_dispatch_bind.sv
