+incdir+rtl/include
dv/sva/lgz_check_pkg.sv
-f rtl/common/files.f
-f rtl/sfq/files.f
dv/sva/lgz_sfq_chk.sv
dv/tb/sfq/tb_sfq.sv
