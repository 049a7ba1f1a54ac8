+incdir+rtl/include
+incdir+dv/tb/job
dv/sva/lgz_check_pkg.sv
-f rtl/common/files.f
-f rtl/job/files.f
-f rtl/csr/files.f
dv/sva/lgz_job_chk.sv
dv/sva/lgz_csr_chk.sv
dv/tb/job/tb_job.sv
-f dv/model/model.f
