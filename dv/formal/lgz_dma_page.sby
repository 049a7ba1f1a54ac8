[tasks]
prove_free free prove
prove_fixed fixed prove
cover free cover
faults free bmc
faults_fixed fixed bmc

[options]
prove: mode prove
cover: mode cover
bmc: mode bmc
bmc: depth 12
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices
bmc: smtbmc yices

[script]
free: read_slang -G FIXED_ALLOC=0 --top lgz_dma_page_prop lgz_rr_arb.v lgz_dma_page.v lgz_dma_page_prop.sv
fixed: read_slang -G FIXED_ALLOC=1 --top lgz_dma_page_prop lgz_rr_arb.v lgz_dma_page.v lgz_dma_page_prop.sv
prep -top lgz_dma_page_prop
flatten
opt_clean

[files]
../../rtl/common/lgz_rr_arb.v
../../rtl/dma/lgz_dma_page.v
../../rtl/include/lgz_params.vh
../../rtl/include/lgz_mem.vh
lgz_dma_page_prop.sv
