-f rtl/lgz_fec.f
-f dv/model/model.f
+incdir+rtl/include
+incdir+dv/tb/top
-f dv/sva/sva.f
dv/bfm/lgz_bfm_pkg.sv
dv/bfm/lgz_portal_bfm.sv
dv/bfm/lgz_mem_bfm.sv
dv/bfm/lgz_xlate_agent.sv
dv/bfm/lgz_apb_bfm.sv
dv/bfm/lgz_irq_mon.sv
dv/tb/top/tb_lgz_fec.sv
