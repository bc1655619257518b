`verilator_config
// Queues of the front-end cluster are credited before a push, the page buffer's readies are
// guaranteed by the hazard table's credits, and the poison, scrub and MSHR-resolution ports of
// the hazard table have no source yet
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/rga_top_front*.sv"
// Structs cross the cluster whole and each stage reads the fields it needs
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/rga_top_front*.sv" -match "*Bits of*"
// The cluster takes the job and fill-line types of the decoder package and none of its constants
lint_off -rule UNUSEDPARAM -file "*rtl/lzd/rga_lzd_pkg.sv"
