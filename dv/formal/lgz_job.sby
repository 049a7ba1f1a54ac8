[tasks]
bmc
cover
faults

[options]
bmc: mode bmc
bmc: depth 14
cover: mode cover
cover: depth 40
faults: mode bmc
faults: depth 16

[engines]
bmc: abc bmc3
cover: smtbmc yices
faults: smtbmc yices

[script]
read_slang --top lgz_job_prop lgz_ram_1r1w.v lgz_job_order.v lgz_job_check.v lgz_job_rec.v lgz_job.v lgz_job_prop.sv
prep -top lgz_job_prop
flatten
opt_clean

[files]
../../rtl/common/lgz_ram_1r1w.v
../../rtl/job/lgz_job_order.v
../../rtl/job/lgz_job_check.v
../../rtl/job/lgz_job_rec.v
../../rtl/job/lgz_job.v
../../rtl/include/lgz_params.vh
../../rtl/include/lgz_desc.vh
../../rtl/include/lgz_rec.vh
../../rtl/include/lgz_regs.vh
../../rtl/include/lgz_job.vh
lgz_job_prop.sv
