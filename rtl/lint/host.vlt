`verilator_config
// AxLOCK, AxCACHE, AxPROT and AxQOS are ignored by the host port
lint_off -rule UNUSEDSIGNAL -file "*rtl/host/rga_host_axi.sv" -match "*s_axi_a?lock*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/host/rga_host_axi.sv" -match "*s_axi_a?cache*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/host/rga_host_axi.sv" -match "*s_axi_a?prot*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/host/rga_host_axi.sv" -match "*s_axi_a?qos*"
// Free queues never fill because they hold at most every tracker once
lint_off -rule PINCONNECTEMPTY -file "*rtl/host/rga_host_*.sv" -match "*in_ready*"
// Checkers take whole structs and look at some of their fields
lint_off -rule UNUSEDSIGNAL -file "*rtl/host/rga_host_*_checker.sv"
