-f rtl/common/common.f
rtl/host/rga_host_pkg.sv
rtl/host/rga_host_hazard_pkg.sv
rtl/host/rga_host_hazard_readers.sv
rtl/host/rga_host_hazard_park.sv
rtl/host/rga_host_hazard_engines.sv
rtl/host/rga_host_hazard_window.sv
rtl/host/rga_host_hazard_release.sv
rtl/host/rga_host_hazard_slots.sv
rtl/host/rga_host_hazard.sv
