`verilator_config
// A package carries constants for every build and for several units, and a lint top uses only some
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"
// The stripe-count helpers take the top bits of a reciprocal product
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/rga_pkg.sv"
// Checkers sample the reset in disable iff, which Verilator counts as a synchronous use
lint_off -rule SYNCASYNCNET
// The decoder and the raw-line builder have no restart yet, so they ignore the resend flag and treat
// every failed verdict as final
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/rga_top_memory_raw.sv" -match "*integ_raw_verdict*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lzd/rga_lzd_stream.sv" -match "*in_stream_beat*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lzd/rga_lzd_out.sv" -match "*in_out_verdict*"
