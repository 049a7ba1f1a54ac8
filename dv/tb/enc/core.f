+incdir+rtl/include
dv/sva/lgz_check_pkg.sv
-f rtl/common/files.f
rtl/enc/lgz_enc_in.v
rtl/enc/lgz_enc_rsc.v
dv/sva/lgz_first_edge.sv
dv/sva/lgz_common_chk.sv
dv/sva/lgz_enc_chk.sv
dv/tb/enc/tb_enc_core.sv
-f dv/model/model.f
dv/tb/enc/tb_enc_dpi.c
