`verilator_config
// Queues sized to the MSHR and write-back counts, and the walker's correction queue, whose room is
// counted before each decode, cannot overflow, so their ready and count outputs stay open
lint_off -rule PINCONNECTEMPTY -file "*rtl/map/rga_map*.sv" -match "*'in_ready'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/map/rga_map*.sv" -match "*'fifo_count'*"
// Line and page helpers each take a bit field of their argument
lint_off -rule UNUSEDSIGNAL -file "*rtl/map/rga_map*.sv" -match "*function variable*"
// Checkers take whole structs and look at some of their fields
lint_off -rule UNUSEDSIGNAL -file "*rtl/map/rga_map*_checker.sv"
// The package also carries figures for the testbench and the hazard table
lint_off -rule UNUSEDPARAM -file "*rtl/map/rga_map_pkg.sv"
// A map-table stripe is only corrected blind, so the symbol count and device of a decoder result go unused
lint_off -rule UNUSEDSIGNAL -file "*rtl/map/rga_map_walker.sv" -match "*rsdec_walk_result*"
