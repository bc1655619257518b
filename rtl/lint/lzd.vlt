`verilator_config
// Rotations build a double-width vector and keep only the 32 lanes they need
lint_off -rule UNUSEDSIGNAL -file "*rtl/lzd/rga_lzd_pkg.sv" -match "*shifted*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lzd/rga_lzd_gather.sv" -match "*history_span*"
// The checker takes whole structs and looks at some of their fields
lint_off -rule UNUSEDSIGNAL -file "*rtl/lzd/rga_lzd_checker.sv"
// The token class reads only some of the header fields
lint_off -rule UNUSEDSIGNAL -file "*rtl/lzd/rga_lzd_stream.sv" -match "*'head'*"
