`verilator_config
// FIFO occupancy outputs that the allocator does not need are left open
lint_off -rule PINCONNECTEMPTY -file "*rtl/alloc/rga_alloc*.sv" -match "*'fifo_count'*"
// The package holds sizing for the allocator and its testbench, and each user takes only some of it
lint_off -rule UNUSEDPARAM -file "*rtl/alloc/rga_alloc_pkg.sv"
// Checkers take whole structs and look at some of their fields
lint_off -rule UNUSEDSIGNAL -file "*rtl/alloc/rga_alloc*_checker.sv"
// A node takes one blind decode of its own, so the symbol count and tag of the decoder result go unused
lint_off -rule UNUSEDSIGNAL -file "*rtl/alloc/rga_alloc_node.sv" -match "*rsdec_node_result*"
