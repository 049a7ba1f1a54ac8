[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --top lgz_itc_stream_equiv lgz_fifo.v lgz_itc_stream.v lgz_itc_stream_mutant.v lgz_itc_stream_equiv.sv
prep -top lgz_itc_stream_equiv
flatten
memory_map
opt_clean

[files]
../../../rtl/itc/lgz_itc_stream.v
../../../rtl/common/lgz_fifo.v
../../../rtl/include/lgz_params.vh
../../../rtl/include/lgz_core.vh
lgz_itc_stream_mutant.v
lgz_itc_stream_equiv.sv
