`verilator_config
// Scrub, credit, status and occupancy outputs of the units are left open until scrub and the correction step exist
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/rga_top_memory*.sv"
// The cluster takes the whole register set and uses only the slab area, the limits and the warning level
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/rga_top_memory.sv" -match "*csr_cfg*"
// Assignments also carry subchannel and kind, which the ticket table already holds
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/rga_top_memory_jobs.sv" -match "*disp_xbar_*"
// The slot index is narrower than the decoder field, and error lines need no raw line
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/rga_top_memory_deflate.sv" -match "*jobs_deflate_*"
// Decoder and pool fields of the route were used to steer the beat here
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/rga_top_memory_raw.sv" -match "*integ_raw_beat_route*"
// The release side reads a slot's counts and verdicts, and the resend its segment starts
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/rga_top_memory_raw.sv" -match "*release_job*"
// Checkers take whole structs and look at some of their fields
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/rga_top_memory*_checker.sv"
// The ECC fetch needs only the failing segment's position and slab from the request
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/rga_top_memory_ecc_intake.sv" -match "*integ_ecc_fetch*"
// Returned stripes are sorted by the request order, and their ticket is kept only beside them
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/rga_top_memory_ecc_fetch.sv" -match "*sink_head*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/rga_top_memory_ecc_fetch.sv" -match "*chan_ecc_job*"
// The error path keeps whole requests, job reports and segment records and reads the fields each step needs
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/rga_top_memory_ecc_intake.sv" -match "*item_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/rga_top_memory_ecc*.sv" -match "*seg*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/rga_top_memory_ecc_*.sv" -match "*rec_q*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/rga_top_memory_ecc_plan.sv" -match "*retry_now*"
// The device and count of a correction are not logged yet
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/rga_top_memory_ecc_events.sv" -match "*fix_ecc_beat*"
// The error path raises no poison request yet
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/rga_top_memory.sv" -match "*front_mem_poison_ready*"
