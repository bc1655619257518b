`verilator_config
// The hazard table takes only the request structs from the front-end package
lint_off -rule UNUSEDPARAM -file "*rtl/host/rga_host_pkg.sv"
// Checkers take whole structs and look at some of their fields
lint_off -rule UNUSEDSIGNAL -file "*rtl/host/rga_host_hazard*_checker.sv"
