+incdir+rtl/include
dv/sva/lgz_check_pkg.sv
-f rtl/common/files.f
-f rtl/atc/files.f
dv/sva/lgz_first_edge.sv
dv/sva/lgz_common_chk.sv
dv/sva/lgz_atc_chk.sv
dv/tb/atc/tb_atc.sv
