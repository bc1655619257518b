-f rtl/common/common.f
rtl/chan/rga_chan_pkg.sv
rtl/chan/rga_chan_expand.sv
rtl/chan/rga_chan_ring.sv
rtl/chan/rga_chan_wq.sv
rtl/chan/rga_chan_ecc_addr.sv
rtl/chan/rga_chan_return.sv
rtl/chan/rga_chan.sv
