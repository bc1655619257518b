dv/ddr5/rga_ddr5_model.sv
dv/ddr5/rga_ddr5_checker.sv
dv/ddr5/rga_ddr5_bind.sv
