[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang -I . --top lgz_crc --top lgz_crc_mutant lgz_ram_1r1w.v lgz_crc.v lgz_crc_mutant.v
proc
opt_clean
memory -nomap
opt_clean
async2sync
equiv_make lgz_crc lgz_crc_mutant lgz_crc_equiv
hierarchy -top lgz_crc_equiv
equiv_struct
equiv_simple -seq 1
equiv_status -assert
equiv_remove
opt_clean

[files]
../../../rtl/crc/lgz_crc.v
../../../rtl/common/lgz_ram_1r1w.v
../../../rtl/include/lgz_params.vh
../../../rtl/include/lgz_core.vh
../../../rtl/include/lgz_gf2.vh
lgz_crc_mutant.v
