[tasks]
bmc
prove
cover

[options]
bmc: mode bmc
bmc: depth 8
cover: mode cover
cover: depth 12
prove: mode prove
prove: timeout 900

[engines]
bmc: smtbmc yices
cover: smtbmc yices
prove: abc pdr

[script]
read_slang -D FORMAL -D RGA_BUILD_REDUCED --top rga_formal_hazard rga_pkg.sv rga_host_pkg.sv rga_host_hazard_pkg.sv rga_ram_1r1w.sv rga_host_hazard_readers.sv rga_host_hazard_park.sv rga_host_hazard_engines.sv rga_host_hazard_window.sv rga_host_hazard_release.sv rga_host_hazard_slots.sv rga_host_hazard.sv rga_host_hazard_order_checker.sv rga_formal_hazard.sv
prep -top rga_formal_hazard
flatten
memory_map
opt -fast
opt_clean

[files]
../rtl/common/rga_pkg.sv
../rtl/host/rga_host_pkg.sv
../rtl/host/rga_host_hazard_pkg.sv
../rtl/host/rga_host_hazard_readers.sv
../rtl/common/rga_ram_1r1w.sv
../rtl/host/rga_host_hazard_park.sv
../rtl/host/rga_host_hazard_engines.sv
../rtl/host/rga_host_hazard_window.sv
../rtl/host/rga_host_hazard_release.sv
../rtl/host/rga_host_hazard_slots.sv
../rtl/host/rga_host_hazard.sv
rga_host_hazard_order_checker.sv
rga_formal_hazard.sv
