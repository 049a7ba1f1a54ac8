+incdir+rtl/include
dv/sva/lgz_check_pkg.sv
rtl/common/lgz_ram_sp.v
rtl/common/lgz_ram_1r1w.v
rtl/common/lgz_fifo.v
-f rtl/qpp/files.f
-f rtl/crc/files.f
-f rtl/siso/files.f
-f rtl/itc/files.f
dv/sva/lgz_first_edge.sv
dv/sva/lgz_qpp_chk.sv
dv/sva/lgz_crc_chk.sv
dv/sva/lgz_itc_chk.sv
dv/tb/core/tb_core.sv
-f dv/model/model.f
