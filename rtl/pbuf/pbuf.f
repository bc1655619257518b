-f rtl/common/common.f
rtl/pbuf/rga_pbuf_pkg.sv
rtl/pbuf/rga_pbuf_victim.sv
rtl/pbuf/rga_pbuf_offer.sv
rtl/pbuf/rga_pbuf_pick.sv
rtl/pbuf/rga_pbuf_wipe.sv
rtl/pbuf/rga_pbuf_free.sv
rtl/pbuf/rga_pbuf_cmd.sv
rtl/pbuf/rga_pbuf_lines.sv
rtl/pbuf/rga_pbuf_stream.sv
rtl/pbuf/rga_pbuf.sv
