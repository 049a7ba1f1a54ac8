[tasks]
prove_n3 n3 prove
prove_n4 n4 prove
prove_n8 n8 prove
cover_n3 n3 cover
cover_n4 n4 cover
cover_n8 n8 cover
faults_n4 n4 bmc

[options]
prove: mode prove
cover: mode cover
bmc: mode bmc
bmc: depth 16
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices
bmc: smtbmc yices

[script]
n3: read_slang -G N=3 -G INDEX_W=2 --top lgz_rr_arb_prop lgz_rr_arb.v lgz_rr_arb_prop.sv
n4: read_slang -G N=4 -G INDEX_W=2 --top lgz_rr_arb_prop lgz_rr_arb.v lgz_rr_arb_prop.sv
n8: read_slang -G N=8 -G INDEX_W=3 --top lgz_rr_arb_prop lgz_rr_arb.v lgz_rr_arb_prop.sv
prep -top lgz_rr_arb_prop

[files]
../../rtl/common/lgz_rr_arb.v
lgz_rr_arb_prop.sv
