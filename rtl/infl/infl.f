-f rtl/common/common.f
rtl/lzd/rga_lzd_pkg.sv
rtl/infl/rga_infl_pkg.sv
rtl/infl/rga_infl_bits.sv
rtl/infl/rga_infl_canon.sv
rtl/infl/rga_infl_header.sv
rtl/infl/rga_infl_decode.sv
rtl/infl/rga_infl_literal.sv
rtl/infl/rga_infl_exec.sv
rtl/infl/rga_infl_out.sv
rtl/infl/rga_infl_restart.sv
rtl/infl/rga_infl_lane.sv
rtl/infl/rga_infl.sv
