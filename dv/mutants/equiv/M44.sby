[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang --top lgz_csr_equiv lgz_csr_errlog.v lgz_csr.v lgz_csr_mutant.v lgz_csr_equiv.sv
prep -top lgz_csr_equiv
flatten
memory_map
opt_clean

[files]
../../../rtl/csr/lgz_csr.v
../../../rtl/csr/lgz_csr_errlog.v
../../../rtl/include/lgz_params.vh
../../../rtl/include/lgz_rec.vh
../../../rtl/include/lgz_regs.vh
lgz_csr_mutant.v
lgz_csr_equiv.sv
