[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --top lgz_enc_equiv lgz_enc.v lgz_enc_mutant.v lgz_enc_equiv.sv
prep -top lgz_enc_equiv
flatten
memory_map
opt -fast
opt_clean

[files]
../../../rtl/enc/lgz_enc.v
../../../rtl/include/lgz_params.vh
../../../rtl/include/lgz_desc.vh
../../../rtl/include/lgz_rec.vh
../../../rtl/include/lgz_enc.vh
../../../rtl/include/lgz_enc_cost.vh
lgz_enc_mutant.v
lgz_enc_equiv.sv
