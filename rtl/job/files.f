rtl/job/lgz_job_order.v
rtl/job/lgz_job_ctx.v
rtl/job/lgz_job_check.v
rtl/job/lgz_job_rec.v
rtl/job/lgz_job_wait.v
rtl/job/lgz_job_start.v
rtl/job/lgz_job_result.v
rtl/job/lgz_job.v
