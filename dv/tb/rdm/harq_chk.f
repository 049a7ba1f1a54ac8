dv/sva/lgz_check_pkg.sv
dv/sva/lgz_harq_chk.sv
dv/tb/rdm/lgz_harq_chk_tb.sv
