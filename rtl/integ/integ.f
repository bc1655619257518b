-f rtl/common/common.f
rtl/integ/rga_integ_table_pkg.sv
rtl/integ/rga_integ_pkg.sv
rtl/integ/rga_integ_crc.sv
rtl/integ/rga_integ_rsenc.sv
rtl/integ/rga_integ_wr_stripe.sv
rtl/integ/rga_integ_wr.sv
rtl/integ/rga_integ_crc_check.sv
rtl/integ/rga_integ_rd_pack.sv
rtl/integ/rga_integ_rd_report.sv
rtl/integ/rga_integ_rd.sv
rtl/integ/rga_integ_rsdec_bm.sv
rtl/integ/rga_integ_rsdec_forney.sv
rtl/integ/rga_integ_rsdec.sv
rtl/integ/rga_integ_rsdec_arb.sv
rtl/integ/rga_integ_rsdec_share.sv
rtl/integ/rga_integ_fix_pick.sv
rtl/integ/rga_integ_fix.sv
