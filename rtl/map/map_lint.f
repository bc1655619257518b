-f rtl/map/map.f
-f rtl/common/common_sva.f
rtl/map/rga_map_checker.sv
rtl/map/rga_map_walker_checker.sv
rtl/map/rga_map_wb_checker.sv
rtl/map/rga_map_scan_checker.sv
rtl/map/rga_map_bind.sv
