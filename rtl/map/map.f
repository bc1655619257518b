-f rtl/common/common.f
rtl/chan/rga_chan_pkg.sv
rtl/map/rga_map_pkg.sv
rtl/integ/rga_integ_table_pkg.sv
rtl/integ/rga_integ_pkg.sv
rtl/map/rga_map_rsenc.sv
rtl/map/rga_map_walker.sv
rtl/map/rga_map_wb.sv
rtl/map/rga_map_scan.sv
rtl/map/rga_map_mshr.sv
rtl/map/rga_map_ways.sv
rtl/map/rga_map_merge.sv
rtl/map/rga_map_select.sv
rtl/map/rga_map.sv
