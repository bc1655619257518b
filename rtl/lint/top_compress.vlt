`verilator_config
// FIFOs that take their room from in_ready leave their occupancy count open
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/rga_top_compress*.sv" -match "*'fifo_count'*"
// Each compressor has at most one slab request open, so the order queue of one entry per compressor never fills
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/rga_top_compress_slab.sv" -match "*'in_ready'*"
// The cluster reads only the encoder thresholds out of the register set
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/rga_top_compress*.sv" -match "*csr_cfg*"
// Checkers take whole structs and look at a few fields
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/rga_top_compress*_checker.sv"
// Until the encoder reads the histograms, a page is released on its last set, whatever its slot
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/rga_top_compress_lane.sv" -match "*lzc_enc_hist_done*"
