+incdir+rtl/include
dv/sva/lgz_check_pkg.sv
-f rtl/common/files.f
-f rtl/atc/files.f
-f rtl/dma/files.f
dv/bfm/lgz_bfm_pkg.sv
dv/bfm/lgz_mem_bfm.sv
dv/bfm/lgz_xlate_agent.sv
dv/sva/lgz_first_edge.sv
dv/sva/lgz_common_chk.sv
dv/sva/lgz_atc_chk.sv
dv/sva/lgz_dma_chk.sv
dv/tb/mem/lgz_mem_rd_client.sv
dv/tb/mem/lgz_mem_wr_client.sv
dv/tb/mem/lgz_mem_pr_agent.sv
dv/tb/mem/lgz_mem_xcpl_hold.sv
dv/tb/mem/lgz_mem_tb.sv
