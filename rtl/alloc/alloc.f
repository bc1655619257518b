-f rtl/common/common.f
rtl/chan/rga_chan_pkg.sv
rtl/integ/rga_integ_table_pkg.sv
rtl/integ/rga_integ_pkg.sv
rtl/alloc/rga_alloc_pkg.sv
rtl/alloc/rga_alloc_node.sv
rtl/alloc/rga_alloc_epoch.sv
rtl/alloc/rga_alloc.sv
