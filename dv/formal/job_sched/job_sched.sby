# The validation pipeline is replaced by a free verdict with its real latency;
# its rules are covered by the unit testbench. The rest of the scheduler is whole.
# The prove task leaves out the time bounds and closes by k-induction on the
# harness's invariants; the order task checks the bounds to its depth.
[tasks]
prove safety
order
reach

[options]
prove: mode prove
prove: depth 2
order: mode bmc
order: depth 90
reach: mode cover
reach: depth 64

[engines]
prove: smtbmc yices
order: smtbmc bitwuzla
reach: smtbmc yices

[script]
safety: read_slang -D FORMAL -D SAFETY_ONLY -I . --top job_sched_formal desc_check_abstract.v vmd_job_fetch.v vmd_job_slot.v vmd_job_cpl.v vmd_job_sched.v job_sched_formal.sv
~safety: read_slang -D FORMAL -I . --top job_sched_formal desc_check_abstract.v vmd_job_fetch.v vmd_job_slot.v vmd_job_cpl.v vmd_job_sched.v job_sched_formal.sv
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
