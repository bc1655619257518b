-f rtl/enc/enc.f
-f rtl/common/common_sva.f
rtl/enc/rga_enc_checker.sv
rtl/enc/rga_enc_serial_checker.sv
rtl/enc/rga_enc_code_checker.sv
rtl/enc/rga_enc_head_checker.sv
rtl/enc/rga_enc_huff_checker.sv
rtl/enc/rga_enc_hwrite_checker.sv
rtl/enc/rga_enc_deflate_checker.sv
rtl/enc/rga_enc_dflow_checker.sv
rtl/enc/rga_enc_dpack_checker.sv
rtl/enc/rga_enc_ring_checker.sv
rtl/enc/rga_enc_bind.sv
rtl/enc/rga_enc_code_bind.sv
