-f rtl/common/common.f
rtl/lzc/rga_lzc_pkg.sv
rtl/enc/rga_enc_pkg.sv
rtl/enc/rga_enc_code.sv
rtl/enc/rga_enc_head.sv
rtl/enc/rga_enc_hpack.sv
rtl/enc/rga_enc_hwrite.sv
rtl/enc/rga_enc_huff.sv
rtl/enc/rga_enc_size.sv
rtl/enc/rga_enc_select.sv
rtl/enc/rga_enc_pack.sv
rtl/enc/rga_enc_ring.sv
rtl/enc/rga_enc_dflow.sv
rtl/enc/rga_enc_dcode.sv
rtl/enc/rga_enc_dpack.sv
rtl/enc/rga_enc_serial.sv
rtl/enc/rga_enc.sv
