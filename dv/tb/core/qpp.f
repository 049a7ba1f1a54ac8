+incdir+rtl/include
dv/sva/lgz_check_pkg.sv
-f rtl/qpp/files.f
rtl/common/lgz_ram_sp.v
rtl/common/lgz_ram_1r1w.v
dv/tb/core/tb_qpp.sv
