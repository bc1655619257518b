rtl/common/rga_pkg.sv
rtl/common/rga_ram_1rw.sv
rtl/common/rga_ram_1r1w.sv
rtl/common/rga_fifo.sv
