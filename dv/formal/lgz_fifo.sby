[tasks]
prove_depth2 depth2 prove
prove_depth3 depth3 prove
prove_depth4 depth4 prove
cover_depth2 depth2 cover
cover_depth3 depth3 cover
cover_depth4 depth4 cover
faults_depth3 depth3 bmc

[options]
prove: mode prove
cover: mode cover
bmc: mode bmc
bmc: depth 10
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices
bmc: smtbmc yices

[script]
depth2: read_slang -G WIDTH=4 -G DEPTH=2 -G ADDR_W=1 --top lgz_fifo_prop lgz_fifo.v lgz_fifo_prop.sv
depth3: read_slang -G WIDTH=4 -G DEPTH=3 -G ADDR_W=2 --top lgz_fifo_prop lgz_fifo.v lgz_fifo_prop.sv
depth4: read_slang -G WIDTH=4 -G DEPTH=4 -G ADDR_W=2 --top lgz_fifo_prop lgz_fifo.v lgz_fifo_prop.sv
prep -top lgz_fifo_prop

[files]
../../rtl/common/lgz_fifo.v
lgz_fifo_prop.sv
