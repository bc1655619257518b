-f rtl/common/common.f
rtl/lzc/rga_lzc_pkg.sv
rtl/lzc/rga_lzc_first.sv
rtl/lzc/rga_lzc_near.sv
rtl/lzc/rga_lzc_far.sv
rtl/lzc/rga_lzc_cand.sv
rtl/lzc/rga_lzc_parse.sv
rtl/lzc/rga_lzc_shape.sv
rtl/lzc/rga_lzc_out.sv
rtl/lzc/rga_lzc_hist_count.sv
rtl/lzc/rga_lzc_hist.sv
rtl/lzc/rga_lzc.sv
