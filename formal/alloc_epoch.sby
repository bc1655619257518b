[tasks]
prove
bmc

[options]
prove: mode prove
prove: timeout 900
bmc: mode bmc
bmc: depth 10

[engines]
prove: abc pdr
bmc: abc bmc3

[script]
read_slang -D FORMAL -D RGA_BUILD_REDUCED --top rga_formal_epoch rga_pkg.sv rga_fifo.sv rga_chan_pkg.sv rga_integ_table_pkg.sv rga_integ_pkg.sv rga_alloc_pkg.sv rga_alloc_epoch.sv rga_formal_epoch.sv
prep -top rga_formal_epoch

[files]
../rtl/common/rga_pkg.sv
../rtl/common/rga_fifo.sv
../rtl/chan/rga_chan_pkg.sv
../rtl/integ/rga_integ_table_pkg.sv
../rtl/integ/rga_integ_pkg.sv
../rtl/alloc/rga_alloc_pkg.sv
../rtl/alloc/rga_alloc_epoch.sv
rga_formal_epoch.sv
