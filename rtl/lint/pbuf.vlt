`verilator_config
// The bank helpers take the whole line index and use the bank or the row part of it
lint_off -rule UNUSEDSIGNAL -file "*rtl/pbuf/rga_pbuf_lines.sv" -match "*function variable*'line'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pbuf/rga_pbuf_pkg.sv" -match "*function variable*'line'*"
// Forwarding compares frame and line only, the full-line flag is for the C stage
lint_off -rule UNUSEDSIGNAL -file "*rtl/pbuf/rga_pbuf_lines.sv" -match "*_prev'*"
// The line store takes whole requests, and the page was already used by the tag compare
lint_off -rule UNUSEDSIGNAL -file "*rtl/pbuf/rga_pbuf_lines.sv" -match "*_req_a'*"
// Frame numbers are eight bits wide in every build and the Small build uses six
lint_off -rule UNUSEDSIGNAL -file "*rtl/pbuf/rga_pbuf_offer.sv" -match "*victim_*_frame_q*"
// Checkers take whole structs and look at some of their fields
lint_off -rule UNUSEDSIGNAL -file "*rtl/pbuf/rga_pbuf_checker.sv"
