rtl/common/rga_fifo_checker.sv
rtl/common/rga_common_bind.sv
