-f rtl/lzc/lzc_lint.f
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
rtl/enc/rga_enc_checker.sv
rtl/enc/rga_enc_serial_checker.sv
rtl/enc/rga_enc_ring_checker.sv
rtl/enc/rga_enc_code_checker.sv
rtl/enc/rga_enc_head_checker.sv
rtl/enc/rga_enc_huff_checker.sv
rtl/enc/rga_enc_hwrite_checker.sv
rtl/enc/rga_enc_deflate_checker.sv
rtl/enc/rga_enc_dflow_checker.sv
rtl/enc/rga_enc_dpack_checker.sv
rtl/enc/rga_enc_bind.sv
rtl/enc/rga_enc_code_bind.sv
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
rtl/integ/rga_integ_wr_checker.sv
rtl/integ/rga_integ_rsenc_checker.sv
rtl/integ/rga_integ_rd_checker.sv
rtl/integ/rga_integ_rsdec_checker.sv
rtl/integ/rga_integ_rsdec_share_checker.sv
rtl/integ/rga_integ_bind.sv
rtl/top/rga_top_compress_pkg.sv
rtl/top/rga_top_compress_merge.sv
rtl/top/rga_top_compress_stream.sv
rtl/top/rga_top_compress_hold.sv
rtl/top/rga_top_compress_slab.sv
rtl/top/rga_top_compress_lane.sv
rtl/top/rga_top_compress.sv
rtl/top/rga_top_compress_checker.sv
rtl/top/rga_top_compress_lane_checker.sv
rtl/top/rga_top_compress_hold_checker.sv
rtl/top/rga_top_compress_slab_checker.sv
rtl/top/rga_top_compress_bind.sv
