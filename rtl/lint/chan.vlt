`verilator_config
// FIFO occupancy outputs that the subchannel scheduler does not need are left open
lint_off -rule PINCONNECTEMPTY -file "*rtl/chan/rga_chan*.sv" -match "*'fifo_count'*"
// Only the bulk ring's whole-job flag and the host ring's slot count steer the output merge
lint_off -rule PINCONNECTEMPTY -file "*rtl/chan/rga_chan_return.sv" -match "*'ring_out_whole'*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/chan/rga_chan_return.sv" -match "*'ring_used'*"
// The dispatcher picks decoders from the pool's own assignments and never reads the pool's busy mask
lint_off -rule PINCONNECTEMPTY -file "*rtl/chan/rga_chan_dispatch.sv" -match "*'pool_busy'*"
// The Deflate pool is built with QUEUED off and never queues a read, so its queued flag has no reader
lint_off -rule PINCONNECTEMPTY -file "*rtl/chan/rga_chan_dispatch.sv" -match "*'pool_disp_queued'*"
// The reciprocal multiply keeps only the quotient bits of its product
lint_off -rule UNUSEDSIGNAL -file "*rtl/chan/rga_chan_ecc_addr.sv" -match "*product*"
// Checkers take whole structs and look at some of their fields
lint_off -rule UNUSEDSIGNAL -file "*rtl/chan/rga_chan*_checker.sv"
// The package holds sizing shared with the allocator and the testbench, and each user takes only some of it
lint_off -rule UNUSEDPARAM -file "*rtl/chan/rga_chan_pkg.sv"
