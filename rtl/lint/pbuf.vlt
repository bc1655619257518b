`verilator_config
// The stream FIFO count is not needed because stream credits bound the fill level
lint_off -rule PINCONNECTEMPTY -file "*rtl/pbuf/rga_pbuf.sv" -match "*fifo_count*"
// The bank helpers take the whole line index and use the bank or the row part of it
lint_off -rule UNUSEDSIGNAL -file "*rtl/pbuf/rga_pbuf_lines.sv" -match "*function variable*'line'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pbuf/rga_pbuf_pkg.sv" -match "*function variable*'line'*"
// Forwarding compares frame and line only, the full-line flag is for the C stage
lint_off -rule UNUSEDSIGNAL -file "*rtl/pbuf/rga_pbuf_lines.sv" -match "*_prev'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pbuf/rga_pbuf_lines.sv" -match "*_now'*"
// The line store takes whole requests, and the page was already used by the tag compare
lint_off -rule UNUSEDSIGNAL -file "*rtl/pbuf/rga_pbuf_lines.sv" -match "*_req_a'*"
// The stream FIFO ready is only checked by the bound checker
lint_off -rule UNUSEDSIGNAL -file "*rtl/pbuf/rga_pbuf.sv" -match "*stream_in_ready*"
// The clamp only tests the top bits of the age distance
lint_off -rule UNUSEDSIGNAL -file "*rtl/pbuf/rga_pbuf.sv" -match "*clamp_distance*"
// Frame numbers are eight bits wide in every build and the Small build uses six
lint_off -rule UNUSEDSIGNAL -file "*rtl/pbuf/rga_pbuf_offer.sv" -match "*victim_*_frame_q*"
// Checkers take whole structs and look at some of their fields
lint_off -rule UNUSEDSIGNAL -file "*rtl/pbuf/rga_pbuf_checker.sv"
