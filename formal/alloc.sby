[tasks]
bmc

[options]
bmc: mode bmc
bmc: depth 18

[engines]
bmc: smtbmc bitwuzla

[script]
read_slang -D FORMAL -D RGA_BUILD_REDUCED --top rga_formal_alloc rga_pkg.sv rga_ram_1r1w.sv rga_fifo.sv rga_chan_pkg.sv rga_integ_table_pkg.sv rga_integ_pkg.sv rga_integ_rsdec_bm.sv rga_integ_rsdec_forney.sv rga_integ_rsdec.sv rga_integ_rsdec_arb.sv rga_integ_rsdec_share.sv rga_alloc_pkg.sv rga_alloc_node.sv rga_alloc_epoch.sv rga_alloc.sv rga_alloc_own_checker.sv rga_formal_alloc.sv
cutpoint w:*node_checker.node_alloc_*
prep -top rga_formal_alloc

[files]
../rtl/common/rga_pkg.sv
../rtl/common/rga_ram_1r1w.sv
../rtl/common/rga_fifo.sv
../rtl/chan/rga_chan_pkg.sv
../rtl/integ/rga_integ_table_pkg.sv
../rtl/integ/rga_integ_pkg.sv
../rtl/integ/rga_integ_rsdec_bm.sv
../rtl/integ/rga_integ_rsdec_forney.sv
../rtl/integ/rga_integ_rsdec.sv
../rtl/integ/rga_integ_rsdec_arb.sv
../rtl/integ/rga_integ_rsdec_share.sv
../rtl/alloc/rga_alloc_pkg.sv
../rtl/alloc/rga_alloc_node.sv
../rtl/alloc/rga_alloc_epoch.sv
../rtl/alloc/rga_alloc.sv
rga_alloc_own_checker.sv
rga_formal_alloc.sv
