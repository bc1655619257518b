[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: timeout 900
bmc: mode bmc
bmc: depth 20
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
bmc: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D FORMAL -D RGA_BUILD_REDUCED --top rga_formal_integ rga_pkg.sv rga_fifo.sv rga_integ_table_pkg.sv rga_integ_pkg.sv rga_integ_crc_check.sv rga_integ_rd_pack.sv rga_integ_rd_report.sv rga_integ_rd.sv rga_integ_rd_fetch_checker.sv rga_formal_integ.sv
prep -top rga_formal_integ
flatten
cutpoint w:dut.check_pass
opt_clean
memory_map
opt -fast
opt_clean

[files]
../rtl/common/rga_pkg.sv
../rtl/common/rga_fifo.sv
../rtl/integ/rga_integ_table_pkg.sv
../rtl/integ/rga_integ_pkg.sv
../rtl/integ/rga_integ_crc_check.sv
../rtl/integ/rga_integ_rd_pack.sv
../rtl/integ/rga_integ_rd_report.sv
../rtl/integ/rga_integ_rd.sv
rga_integ_rd_fetch_checker.sv
rga_formal_integ.sv
