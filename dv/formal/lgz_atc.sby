[tasks]
prove
faults
cover

[options]
prove: mode prove
prove: depth 6
faults: mode bmc
faults: depth 20
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
read_slang --top lgz_atc_prop lgz_fifo.v lgz_rr_arb.v lgz_atc_inv.v lgz_atc.v lgz_atc_prop.sv
prep -top lgz_atc_prop
flatten
opt_clean

[files]
../../rtl/common/lgz_fifo.v
../../rtl/common/lgz_rr_arb.v
../../rtl/atc/lgz_atc_inv.v
../../rtl/atc/lgz_atc.v
../../rtl/include/lgz_params.vh
lgz_atc_prop.sv

[file lgz_mem.vh]
// Translation cache at proof size
localparam ATC_ENTRIES = 4;
localparam ATC_ENTRY_W = 2;
localparam ATC_SLOTS = 8;
localparam ATC_GROUPS = 2;
localparam ATC_GROUP_SIZE = 2;
localparam ATC_USE_W = 4;
localparam ATC_INV_DEPTH = 2;
localparam ATC_INV_ADDR_W = 1;
localparam PAGE_2M_W = 9;
localparam XL_KIND_W = 2;
localparam XL_HIT = 2'd0;
localparam XL_WAIT = 2'd1;
localparam XL_RETRY = 2'd2;
localparam XL_FAULT = 2'd3;
localparam CLIENT_W = 3;
