[tasks]
bmc

[options]
bmc: mode bmc
bmc: depth 10

[engines]
bmc: smtbmc bitwuzla

[script]
read_slang -D FORMAL -D RGA_BUILD_REDUCED --top rga_formal_host rga_pkg.sv rga_ram_1rw.sv rga_ram_1r1w.sv rga_fifo.sv rga_fifo_ram.sv rga_host_pkg.sv rga_host_pick.sv rga_host_order.sv rga_host_rd.sv rga_host_wr.sv rga_host_axi.sv rga_formal_host.sv
prep -top rga_formal_host

[files]
../rtl/common/rga_pkg.sv
../rtl/common/rga_ram_1rw.sv
../rtl/common/rga_ram_1r1w.sv
../rtl/common/rga_fifo.sv
../rtl/common/rga_fifo_ram.sv
../rtl/host/rga_host_pkg.sv
../rtl/host/rga_host_pick.sv
../rtl/host/rga_host_order.sv
../rtl/host/rga_host_rd.sv
../rtl/host/rga_host_wr.sv
../rtl/host/rga_host_axi.sv
rga_formal_host.sv
