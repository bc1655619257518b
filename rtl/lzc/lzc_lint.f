-f rtl/lzc/lzc.f
-f rtl/common/common_sva.f
rtl/lzc/rga_lzc_checker.sv
rtl/lzc/rga_lzc_out_checker.sv
rtl/lzc/rga_lzc_parse_checker.sv
rtl/lzc/rga_lzc_hist_checker.sv
rtl/lzc/rga_lzc_hist_slot_checker.sv
rtl/lzc/rga_lzc_bind.sv
