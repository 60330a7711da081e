# The validation pipeline is replaced by a free verdict with its real latency;
# its rules are covered by the unit testbench. The rest of the scheduler is whole.
[tasks]
prove
order
reach

[options]
prove: mode prove
order: mode bmc
order: depth 90
reach: mode cover
reach: depth 64

[engines]
prove: abc pdr
order: smtbmc bitwuzla
reach: smtbmc bitwuzla

[script]
prove: read_slang -D FORMAL -D SAFETY_ONLY -I . --top job_sched_formal desc_check_abstract.v vmd_job_fetch.v vmd_job_slot.v vmd_job_cpl.v vmd_job_sched.v job_sched_formal.sv
~prove: read_slang -D FORMAL -I . --top job_sched_formal desc_check_abstract.v vmd_job_fetch.v vmd_job_slot.v vmd_job_cpl.v vmd_job_sched.v job_sched_formal.sv
prep -top job_sched_formal
setundef -anyseq

[files]
../../../rtl/vmd_defs.vh
../../../rtl/vmd_job_fetch.v
../../../rtl/vmd_job_slot.v
../../../rtl/vmd_job_cpl.v
../../../rtl/vmd_job_sched.v
desc_check_abstract.v
job_sched_formal.sv
