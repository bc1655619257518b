`verilator_config
// The package carries every build's constants, and a unit uses only some of them
lint_off -rule UNUSEDPARAM -file "*rtl/common/rga_pkg.sv"
// The stripe-count helpers take the top bits of a reciprocal product
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/rga_pkg.sv"
// Checkers sample the reset in disable iff, which Verilator counts as a synchronous use
lint_off -rule SYNCASYNCNET
