-f rtl/infl/infl.f
-f rtl/common/common_sva.f
rtl/infl/rga_infl_lane_checker.sv
rtl/infl/rga_infl_bind.sv
