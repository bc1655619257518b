-f rtl/integ/integ.f
-f rtl/common/common_sva.f
rtl/integ/rga_integ_wr_checker.sv
rtl/integ/rga_integ_rsenc_checker.sv
rtl/integ/rga_integ_rd_checker.sv
rtl/integ/rga_integ_rsdec_checker.sv
rtl/integ/rga_integ_rsdec_share_checker.sv
rtl/integ/rga_integ_fix_checker.sv
rtl/integ/rga_integ_bind.sv
rtl/integ/rga_integ_fix_bind.sv
