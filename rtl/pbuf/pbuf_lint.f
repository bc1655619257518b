-f rtl/pbuf/pbuf.f
-f rtl/common/common_sva.f
rtl/pbuf/rga_pbuf_checker.sv
rtl/pbuf/rga_pbuf_stream_checker.sv
rtl/pbuf/rga_pbuf_cmd_checker.sv
rtl/pbuf/rga_pbuf_bind.sv
