[tasks]
prove
faults
cover

[options]
prove: mode prove
prove: depth 2
faults: mode bmc
faults: depth 6
cover: mode cover
cover: depth 8

[engines]
prove: smtbmc bitwuzla
faults: smtbmc yices
cover: smtbmc yices

[script]
read_slang --top lgz_portal_prop lgz_fifo.v lgz_portal_table.v lgz_portal.v lgz_portal_prop.sv
prep -top lgz_portal_prop
flatten
opt_clean

[files]
../../rtl/common/lgz_fifo.v
../../rtl/portal/lgz_portal_table.v
../../rtl/portal/lgz_portal.v
../../rtl/include/lgz_params.vh
../../rtl/include/lgz_desc.vh
../../rtl/include/lgz_rec.vh
../../rtl/include/lgz_portal.vh
lgz_portal_prop.sv
