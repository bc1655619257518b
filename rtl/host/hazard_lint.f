-f rtl/host/hazard.f
-f rtl/common/common_sva.f
rtl/host/rga_host_hazard_checker.sv
rtl/host/rga_host_hazard_readers_checker.sv
rtl/host/rga_host_hazard_park_checker.sv
rtl/host/rga_host_hazard_bind.sv
