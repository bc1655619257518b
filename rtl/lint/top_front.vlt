`verilator_config
// Queues of the front-end cluster are credited before a push
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/rga_top_front*.sv" -match "*'in_ready'*"
// The page buffer's read ready is guaranteed by the hazard table's credits
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/rga_top_front.sv" -match "*'pbuf_haz_read_ready'*"
// Patrol scrub is not built, and map results reach the hazard table on its B-stage resolve port, so
// the scrub and the other resolve port are tied off and their readies have no reader
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/rga_top_front.sv" -match "*'haz_chan_scrub_ready'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/rga_top_front.sv" -match "*'haz_map_resolve_ready'*"
// The command sequencer ends a zero-range step on the eviction side's pulse, not the hazard table's
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/rga_top_front.sv" -match "*'haz_csr_zero_done'*"
// Structs cross the cluster whole and each stage reads the fields it needs
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/rga_top_front*.sv" -match "*Bits of*"
// The cluster takes the job and fill-line types of the decoder package and none of its constants
lint_off -rule UNUSEDPARAM -file "*rtl/lzd/rga_lzd_pkg.sv"
