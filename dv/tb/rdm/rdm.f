+incdir+rtl/include
dv/sva/lgz_check_pkg.sv
-f rtl/common/files.f
-f rtl/rdm/files.f
dv/sva/lgz_first_edge.sv
dv/sva/lgz_common_chk.sv
dv/sva/lgz_rdm_chk.sv
dv/tb/rdm/lgz_rdm_tb.sv
-f dv/model/model.f
