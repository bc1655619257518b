-f rtl/alloc/alloc.f
-f rtl/common/common_sva.f
rtl/alloc/rga_alloc_checker.sv
rtl/alloc/rga_alloc_epoch_checker.sv
rtl/alloc/rga_alloc_bind.sv
