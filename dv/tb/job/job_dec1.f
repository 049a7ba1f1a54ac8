-f dv/tb/job/job.f
-GDEC_NUM=1
