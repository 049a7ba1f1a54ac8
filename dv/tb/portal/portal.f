+incdir+rtl/include
dv/sva/lgz_check_pkg.sv
-f rtl/common/files.f
-f rtl/portal/files.f
dv/sva/lgz_portal_chk.sv
dv/tb/portal/tb_portal.sv
