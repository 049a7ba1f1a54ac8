[tasks]
prove
faults
cover

[options]
prove: mode prove
prove: depth 3
faults: mode bmc
faults: depth 8
cover: mode cover
cover: depth 8

[engines]
smtbmc yices

[script]
read_slang --top lgz_portal_table_prop lgz_portal_table.v lgz_portal_table_prop.sv
prep -top lgz_portal_table_prop
flatten
opt_clean

[files]
../../rtl/portal/lgz_portal_table.v
../../rtl/include/lgz_params.vh
../../rtl/include/lgz_portal.vh
lgz_portal_table_prop.sv
