`verilator_config
// Each integrity top uses only part of the unit package and of the generated tables
lint_off -rule UNUSEDPARAM -file "*rtl/integ/rga_integ_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/integ/rga_integ_table_pkg.sv"
// FIFOs that take their room from in_ready have their occupancy wired out, and nothing reads it
lint_off -rule UNUSEDSIGNAL -file "*rtl/integ/rga_integ_rd.sv" -match "*fifo_count*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/integ/rga_integ_rd_report.sv" -match "*fifo_count*"
// The reports leave the unit fields for verdict release to the parent
lint_off -rule UNUSEDSIGNAL -file "*rtl/integ/rga_integ_rd_report.sv" -match "*check_meta*"
// Checkers take whole structs and look at a few fields
lint_off -rule UNUSEDSIGNAL -file "*rtl/integ/rga_integ_*_checker.sv"
// The decoder carries one struct down its pipeline, and the evaluator stage no longer needs the syndromes
lint_off -rule UNUSEDSIGNAL -file "*rtl/integ/rga_integ_rsdec.sv" -match "*carry_s9*"
// The split FIFO's count is not needed because its ready alone gates the splitter
lint_off -rule PINCONNECTEMPTY -file "*rtl/integ/rga_integ_rd_pack.sv" -match "*fifo_count*"
// Segment correction reports codewords, not symbols, so the decoder's symbol count goes unused
lint_off -rule UNUSEDSIGNAL -file "*rtl/integ/rga_integ_fix.sv" -match "*dec_out_count*"
