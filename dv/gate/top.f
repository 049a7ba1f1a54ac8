+define+LGZ_GATE
+incdir+rtl/include
+incdir+dv/tb/top
dv/sva/lgz_check_pkg.sv
-f dv/model/model.f
dv/sva/lgz_first_edge.sv
dv/sva/lgz_common_chk.sv
dv/gate/fakeram7_256x256.v
dv/gate/fakeregfile_128x64.v
dv/bfm/lgz_bfm_pkg.sv
dv/bfm/lgz_portal_bfm.sv
dv/bfm/lgz_mem_bfm.sv
dv/bfm/lgz_xlate_agent.sv
dv/bfm/lgz_apb_bfm.sv
dv/bfm/lgz_irq_mon.sv
dv/tb/top/tb_lgz_fec.sv
