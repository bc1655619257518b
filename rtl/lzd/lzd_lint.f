-f rtl/lzd/lzd.f
-f rtl/common/common_sva.f
rtl/lzd/rga_lzd_checker.sv
rtl/lzd/rga_lzd_bind.sv
