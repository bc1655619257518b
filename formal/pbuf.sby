[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 26
cover: mode cover
cover: depth 36

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D RGA_BUILD_REDUCED --top rga_formal_pbuf rga_pkg.sv rga_ram_1r1w.sv rga_fifo.sv rga_pbuf_pkg.sv rga_pbuf_victim.sv rga_pbuf_offer.sv rga_pbuf_pick.sv rga_pbuf_wipe.sv rga_pbuf_free.sv rga_pbuf_cmd.sv rga_pbuf_lines.sv rga_pbuf_stream.sv rga_pbuf.sv rga_pbuf_order_checker.sv rga_formal_pbuf.sv
prep -top rga_formal_pbuf
memory -nomap
flatten
opt -fast
opt_clean
# The line RAM goes to flops, so the bits outside the watched byte drop out
# of the cone (kept as arrays, the solver stalls at the first checked read)
memory_map
opt -fast
splitcells
opt_clean
opt -fast
opt_clean

[files]
../rtl/common/rga_pkg.sv
../rtl/common/rga_ram_1r1w.sv
../rtl/common/rga_fifo.sv
../rtl/pbuf/rga_pbuf_pkg.sv
../rtl/pbuf/rga_pbuf_victim.sv
../rtl/pbuf/rga_pbuf_offer.sv
../rtl/pbuf/rga_pbuf_pick.sv
../rtl/pbuf/rga_pbuf_wipe.sv
../rtl/pbuf/rga_pbuf_free.sv
../rtl/pbuf/rga_pbuf_cmd.sv
../rtl/pbuf/rga_pbuf_lines.sv
../rtl/pbuf/rga_pbuf_stream.sv
../rtl/pbuf/rga_pbuf.sv
rga_pbuf_order_checker.sv
rga_formal_pbuf.sv
