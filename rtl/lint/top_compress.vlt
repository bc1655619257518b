`verilator_config
// Histogram outputs of rga_lzc and the occupancy counts of the cluster FIFOs have no reader yet
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/rga_top_compress*.sv"
// The cluster reads only the encoder thresholds out of the register set
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/rga_top_compress*.sv" -match "*csr_cfg*"
// Checkers take whole structs and look at a few fields
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/rga_top_compress*_checker.sv"
// Until the encoder reads the histograms, a page is released on its last set, whatever its slot
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/rga_top_compress_lane.sv" -match "*lzc_enc_hist_done*"
