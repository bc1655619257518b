-f rtl/common/common.f
rtl/lzd/rga_lzd_pkg.sv
rtl/lzd/rga_lzd_stream_ram.sv
rtl/lzd/rga_lzd_stream.sv
rtl/lzd/rga_lzd_mark.sv
rtl/lzd/rga_lzd_pick.sv
rtl/lzd/rga_lzd_fetch.sv
rtl/lzd/rga_lzd_parse.sv
rtl/lzd/rga_lzd_seq_queue.sv
rtl/lzd/rga_lzd_sched.sv
rtl/lzd/rga_lzd_lanes.sv
rtl/lzd/rga_lzd_gather.sv
rtl/lzd/rga_lzd_out.sv
rtl/lzd/rga_lzd_restart.sv
rtl/lzd/rga_lzd.sv
