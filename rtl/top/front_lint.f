-f rtl/top/front.f
-f rtl/common/common_sva.f
rtl/host/rga_host_rd_checker.sv
rtl/host/rga_host_wr_checker.sv
rtl/host/rga_host_order_checker.sv
rtl/common/rga_fifo_ram_checker.sv
rtl/common/rga_fifo_ram_bind.sv
rtl/host/rga_host_bind.sv
rtl/host/rga_host_hazard_checker.sv
rtl/host/rga_host_hazard_readers_checker.sv
rtl/host/rga_host_hazard_park_checker.sv
rtl/host/rga_host_hazard_bind.sv
rtl/pbuf/rga_pbuf_checker.sv
rtl/pbuf/rga_pbuf_stream_checker.sv
rtl/pbuf/rga_pbuf_cmd_checker.sv
rtl/pbuf/rga_pbuf_bind.sv
rtl/map/rga_map_checker.sv
rtl/map/rga_map_walker_checker.sv
rtl/map/rga_map_wb_checker.sv
rtl/map/rga_map_scan_checker.sv
rtl/map/rga_map_bind.sv
rtl/chan/rga_chan_hold_checker.sv
rtl/top/rga_top_front_checker.sv
rtl/top/rga_top_front_poison_checker.sv
rtl/top/rga_top_front_queue_checker.sv
rtl/top/rga_top_front_bind.sv
