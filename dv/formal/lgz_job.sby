[tasks]
bmc
bmc_record
bmc_pipe
cover
faults
faults_deep

[options]
bmc: mode bmc
bmc: depth 23
bmc_record: mode bmc
bmc_record: depth 23
bmc_pipe: mode bmc
bmc_pipe: depth 23
cover: mode cover
cover: depth 23
cover: vcd off
faults: mode bmc
faults: depth 16
faults: vcd off
faults_deep: mode bmc
faults_deep: depth 23
faults_deep: vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang --top lgz_job_prop lgz_ram_1r1w.v lgz_job_order.v lgz_job_ctx.v lgz_job_check.v lgz_job_rec.v lgz_job_wait.v lgz_job_start.v lgz_job_result.v lgz_job.v lgz_job_prop.sv
prep -top lgz_job_prop
# Reach the covers without the assertions, which a cover trace need not keep
cover: delete t:$check r:FLAVOR=assert %i
# Split the bounded check in three, the record order, the pipeline choice
# and the rest, because together they ran past the time-out on a loaded machine
bmc: delete t:$check r:FLAVOR=assert %i n:*a_pipe_choice n:*a_pipe_no_hold n:*a_record_* n:*a_retire_* %u %u %u %i
bmc_record: delete t:$check r:FLAVOR=assert %i n:*a_record_* n:*a_retire_* %u %d
bmc_pipe: delete t:$check r:FLAVOR=assert %i n:*a_pipe_choice n:*a_pipe_no_hold %u %d
flatten
# Map the memories to flops, because with the solver's arrays every step and
# every trace took several times longer. The cover and fault jobs write no
# waveform, which took minutes, only the witness file.
memory_map
opt_clean

[files]
../../rtl/common/lgz_ram_1r1w.v
../../rtl/job/lgz_job_order.v
../../rtl/job/lgz_job_ctx.v
../../rtl/job/lgz_job_check.v
../../rtl/job/lgz_job_rec.v
../../rtl/job/lgz_job_wait.v
../../rtl/job/lgz_job_start.v
../../rtl/job/lgz_job_result.v
../../rtl/job/lgz_job.v
../../rtl/include/lgz_params.vh
../../rtl/include/lgz_desc.vh
../../rtl/include/lgz_rec.vh
../../rtl/include/lgz_regs.vh
../../rtl/include/lgz_job.vh
../../rtl/include/lgz_gf2.vh
../../rtl/include/lgz_sfq.vh
../../rtl/include/lgz_dec_cost.vh
lgz_job_prop.sv
