`verilator_config
// FIFOs that take their room from in_ready leave their occupancy count open
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/rga_top_memory*.sv" -match "*'fifo_count'*"
// Patrol scrub is not built, so the scheduler's scrub readies have no reader
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/rga_top_memory_sub.sv" -match "*'scrub_chan_*_ready'*"
// The scheduler sends beats to read-side integrity on the beat ready, not on credits
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/rga_top_memory_sub.sv" -match "*'integ_chan_credit'*"
// ERR_CRC counts the log pulses, so the read side's own failure count is not needed
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/rga_top_memory_sub.sv" -match "*'integ_csr_crc_fail_count'*"
// The cluster has no port for the dispatcher's cycle count, and the front end stamps reads with its own
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/rga_top_memory.sv" -match "*'disp_host_time'*"
// ERR_FORMAT adds the per-cycle increments, and no register takes the running count or the error kind
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/rga_top_memory_deflate.sv" -match "*'infl_csr_format_*'*"
// The cluster takes the whole register set and uses only the slab area, the limits and the warning level
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/rga_top_memory.sv" -match "*csr_cfg*"
// Assignments also carry subchannel and kind, which the ticket table already holds
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/rga_top_memory_jobs.sv" -match "*disp_xbar_*"
// The slot index is narrower than the decoder field, and error lines need no raw line
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/rga_top_memory_deflate.sv" -match "*jobs_deflate_*"
// Decoder and pool fields of the route steered the beat and the verdict here, and the builder reads the tag
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/rga_top_memory_raw.sv" -match "*integ_raw_beat_route*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/rga_top_memory_raw.sv" -match "*integ_raw_verdict_route*"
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
// The log takes the device, codeword count and last flag of a correction beat, and the engine its data and flags
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/rga_top_memory_ecc_events.sv" -match "*fix_ecc_beat*"
