-f rtl/csr/csr.f
-f rtl/common/common_sva.f
rtl/csr/rga_csr_checker.sv
rtl/csr/rga_csr_bind.sv
