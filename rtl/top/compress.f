-f rtl/lzc/lzc.f
rtl/csr/rga_csr_pkg.sv
rtl/pbuf/rga_pbuf_pkg.sv
rtl/chan/rga_chan_pkg.sv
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
rtl/integ/rga_integ_table_pkg.sv
rtl/integ/rga_integ_pkg.sv
rtl/integ/rga_integ_crc.sv
rtl/integ/rga_integ_rsenc.sv
rtl/integ/rga_integ_wr_stripe.sv
rtl/integ/rga_integ_wr.sv
rtl/top/rga_top_compress_pkg.sv
rtl/top/rga_top_compress_merge.sv
rtl/top/rga_top_compress_stream.sv
rtl/top/rga_top_compress_hold.sv
rtl/top/rga_top_compress_slab.sv
rtl/top/rga_top_compress_lane.sv
rtl/top/rga_top_compress.sv
