-f rtl/common/common.f
rtl/host/rga_host_pkg.sv
rtl/host/rga_host_pick.sv
rtl/host/rga_host_order.sv
rtl/common/rga_fifo_ram.sv
rtl/host/rga_host_rd.sv
rtl/host/rga_host_wr.sv
rtl/host/rga_host_axi.sv
