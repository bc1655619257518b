-f rtl/common/common.f
rtl/csr/rga_csr_pkg.sv
rtl/csr/rga_csr_counters.sv
rtl/csr/rga_csr_stats.sv
rtl/csr/rga_csr_log.sv
rtl/csr/rga_csr.sv
