-f rtl/common/common.f
rtl/host/rga_host_pkg.sv
rtl/host/rga_host_hazard_pkg.sv
rtl/host/rga_host_pick.sv
rtl/host/rga_host_order.sv
rtl/common/rga_fifo_ram.sv
rtl/host/rga_host_rd.sv
rtl/host/rga_host_wr.sv
rtl/host/rga_host_axi.sv
rtl/host/rga_host_hazard_readers.sv
rtl/host/rga_host_hazard_park.sv
rtl/host/rga_host_hazard_engines.sv
rtl/host/rga_host_hazard_window.sv
rtl/host/rga_host_hazard_release.sv
rtl/host/rga_host_hazard_slots.sv
rtl/host/rga_host_hazard.sv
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
rtl/chan/rga_chan_pkg.sv
rtl/map/rga_map_pkg.sv
rtl/integ/rga_integ_table_pkg.sv
rtl/integ/rga_integ_pkg.sv
rtl/map/rga_map_rsenc.sv
rtl/map/rga_map_walker.sv
rtl/map/rga_map_wb.sv
rtl/map/rga_map_scan.sv
rtl/map/rga_map_mshr.sv
rtl/map/rga_map_ways.sv
rtl/map/rga_map_merge.sv
rtl/map/rga_map_select.sv
rtl/map/rga_map.sv
rtl/lzd/rga_lzd_pkg.sv
rtl/csr/rga_csr_pkg.sv
rtl/top/rga_top_pkg.sv
rtl/top/rga_top_front_pkg.sv
rtl/top/rga_top_front_mapq.sv
rtl/top/rga_top_front_ramq.sv
rtl/top/rga_top_front_build.sv
rtl/top/rga_top_front_jobs.sv
rtl/top/rga_top_front_read.sv
rtl/top/rga_top_front_evict.sv
rtl/top/rga_top_front_poison.sv
rtl/top/rga_top_front_cmd.sv
rtl/top/rga_top_front.sv
