[tasks]
prove
cover
faults

[options]
prove: mode prove
cover: mode cover
cover: depth 24
faults: mode bmc
faults: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices
faults: smtbmc yices

[script]
read_slang --top lgz_dma_walk_prop lgz_dma_walk.v lgz_dma_walk_prop.sv
prep -top lgz_dma_walk_prop
flatten
opt_clean

[files]
../../rtl/dma/lgz_dma_walk.v
../../rtl/include/lgz_params.vh
../../rtl/include/lgz_mem.vh
lgz_dma_walk_prop.sv
