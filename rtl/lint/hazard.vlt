`verilator_config
// The hazard table takes only the request structs from the front-end package
lint_off -rule UNUSEDPARAM -file "*rtl/host/rga_host_pkg.sv"
