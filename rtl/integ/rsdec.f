rtl/integ/rga_integ_rsdec_bm.sv
rtl/integ/rga_integ_rsdec_forney.sv
rtl/integ/rga_integ_rsdec.sv
rtl/integ/rga_integ_rsdec_arb.sv
rtl/integ/rga_integ_rsdec_share.sv
