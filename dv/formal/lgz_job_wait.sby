[tasks]
bmc
cover
faults

[options]
bmc: mode bmc
bmc: depth 10
cover: mode cover
cover: depth 10
faults: mode bmc
faults: depth 10
faults: vcd off

# Bit-level bounded search, because smtbmc with Yices or Bitwuzla had not
# finished step 9 after 15 minutes
[engines]
bmc: abc bmc3
cover: smtbmc yices
faults: smtbmc yices

[script]
read_slang -G IMAGE_W=16 -G ENTRY_NUM=16 --top lgz_job_wait_prop lgz_job_wait.v lgz_job_wait_prop.sv
prep -top lgz_job_wait_prop
flatten
memory_map
opt_clean

[files]
../../rtl/job/lgz_job_wait.v
../../rtl/include/lgz_params.vh
lgz_job_wait_prop.sv
