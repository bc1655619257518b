-f rtl/host/host.f
-f rtl/common/common_sva.f
rtl/host/rga_host_rd_checker.sv
rtl/host/rga_host_wr_checker.sv
rtl/host/rga_host_order_checker.sv
rtl/common/rga_fifo_ram_checker.sv
rtl/common/rga_fifo_ram_bind.sv
rtl/host/rga_host_bind.sv
