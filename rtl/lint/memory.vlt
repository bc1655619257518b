`verilator_config
// Error-path, scrub, credit and occupancy outputs of the units are left open until fault recovery and scrub exist
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/rga_top_memory*.sv"
// The cluster takes the whole register set and uses only the slab area, the limits and the warning level
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/rga_top_memory.sv" -match "*csr_cfg*"
// Assignments also carry subchannel and kind, which the ticket table already holds
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/rga_top_memory_jobs.sv" -match "*disp_xbar_*"
// The slot index is narrower than the decoder field, and error lines need no raw line
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/rga_top_memory_deflate.sv" -match "*jobs_deflate_*"
// Decoder and pool fields of the route were used to steer the beat here
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/rga_top_memory_raw.sv" -match "*integ_raw_beat_route*"
// Checkers take whole structs and look at some of their fields
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/rga_top_memory*_checker.sv"
