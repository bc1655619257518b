-f rtl/common/common.f
rtl/chan/rga_chan_pkg.sv
rtl/chan/rga_chan_dispatch_pool.sv
rtl/chan/rga_chan_dispatch.sv
