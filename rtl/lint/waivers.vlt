`verilator_config
// A package carries constants for every build and for several units, and a lint top uses only some
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"
// The stripe-count helpers take the top bits of a reciprocal product
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/rga_pkg.sv"
// Checkers sample the reset in disable iff, which Verilator counts as a synchronous use
lint_off -rule SYNCASYNCNET
