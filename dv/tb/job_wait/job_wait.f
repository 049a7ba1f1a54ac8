+incdir+rtl/include
dv/sva/lgz_check_pkg.sv
rtl/job/lgz_job_wait.v
dv/tb/job_wait/tb_job_wait.sv
