+incdir+rtl/include
dv/sva/lgz_check_pkg.sv
dv/bfm/lgz_bfm_pkg.sv
dv/bfm/lgz_portal_bfm.sv
dv/bfm/lgz_mem_bfm.sv
dv/bfm/lgz_xlate_agent.sv
dv/bfm/lgz_apb_bfm.sv
dv/bfm/lgz_irq_mon.sv
dv/tb/bfm/tb_lgz_bfm.sv
