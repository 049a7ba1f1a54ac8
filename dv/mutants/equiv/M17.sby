[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --top lgz_rdm_walk_equiv lgz_rdm_walk.v lgz_rdm_walk_mutant.v lgz_rdm_walk_equiv.sv
prep -top lgz_rdm_walk_equiv
flatten
opt_clean

[files]
../../../rtl/rdm/lgz_rdm_walk.v
../../../rtl/include/lgz_params.vh
../../../rtl/include/lgz_rdm.vh
lgz_rdm_walk_mutant.v
lgz_rdm_walk_equiv.sv
