+incdir+rtl/include
dv/sva/lgz_check_pkg.sv
rtl/common/lgz_ram_1r1w.v
rtl/enc/lgz_enc_rm_store.v
rtl/enc/lgz_enc_rm_walk.v
rtl/enc/lgz_enc_rm_sel.v
rtl/enc/lgz_enc_rm_pack.v
rtl/enc/lgz_enc_rm_line.v
rtl/enc/lgz_enc_rm.v
dv/sva/lgz_enc_rm_chk.sv
dv/tb/enc_rm/lgz_enc_rm_tb.sv
-f dv/model/model.f
