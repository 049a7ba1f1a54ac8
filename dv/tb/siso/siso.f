+incdir+rtl/include
dv/sva/lgz_check_pkg.sv
rtl/common/lgz_ram_1r1w.v
-f rtl/siso/files.f
dv/sva/lgz_first_edge.sv
dv/sva/lgz_siso_chk.sv
dv/tb/siso/tb_siso.sv
-f dv/model/model.f
