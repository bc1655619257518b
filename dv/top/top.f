dv/ddr5/rga_ddr5_model.sv
dv/ddr5/rga_ddr5_checker.sv
dv/ddr5/rga_ddr5_bind.sv
dv/top/rga_top_tb_pkg.sv
dv/top/rga_top_axi_master.sv
dv/top/rga_top_apb_master.sv
dv/top/rga_top_port_checker.sv
dv/top/rga_top_mode_pkg.sv
dv/top/rga_top_mode_monitor.sv
formal/rga_host_hazard_order_checker.sv
formal/rga_integ_rd_fetch_checker.sv
formal/rga_chan_grant_checker.sv
formal/rga_pbuf_order_checker.sv
formal/rga_alloc_own_checker.sv
formal/rga_chan_grant_bind.sv
dv/top/rga_top_bind.sv
dv/top/rga_top_tb.sv
