[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 40

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D RGA_BUILD_REDUCED --top rga_chan rga_pkg.sv rga_ram_1r1w.sv rga_fifo.sv rga_chan_pkg.sv rga_chan_expand.sv rga_chan_ring.sv rga_chan_wq.sv rga_chan_ecc_addr.sv rga_chan_return.sv rga_chan.sv rga_chan_grant_checker.sv rga_chan_grant_bind.sv
prep -top rga_chan
flatten
cutpoint c:*beat_ram.mem c:*data_ram.mem c:*out_fifo.slots
opt_clean
memory_map
opt -fast
splitcells
opt_clean

[files]
../rtl/common/rga_pkg.sv
../rtl/common/rga_ram_1r1w.sv
../rtl/common/rga_fifo.sv
../rtl/chan/rga_chan_pkg.sv
../rtl/chan/rga_chan_expand.sv
../rtl/chan/rga_chan_ring.sv
../rtl/chan/rga_chan_wq.sv
../rtl/chan/rga_chan_ecc_addr.sv
../rtl/chan/rga_chan_return.sv
../rtl/chan/rga_chan.sv
rga_chan_grant_checker.sv
rga_chan_grant_bind.sv
