+incdir+rtl/include
dv/sva/lgz_check_pkg.sv
-f rtl/common/files.f
-f rtl/enc/files.f
dv/sva/lgz_first_edge.sv
dv/sva/lgz_common_chk.sv
dv/sva/lgz_enc_chk.sv
dv/sva/lgz_enc_rm_chk.sv
dv/tb/enc/tb_enc.sv
-f dv/model/model.f
