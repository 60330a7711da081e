# The validation pipeline is replaced by a free verdict with its real latency,
# and the descriptor store by free read data, which only feeds job_desc; their
# rules are covered by the unit testbench. The rest of the scheduler is whole.
# The prove tasks close their rules unbounded by k-induction on the harness's
# invariants; the order tasks check them under free timing to their depth, and
# the bound tasks add the time bounds with every unit answering at once.
# The two-context cover tasks have every unit answer at once and drop the
# errors, aborts or invalid descriptors that their covers do not need, since a
# run of a narrower environment is also a run of the free one. ctx_pair checks
# the rules in the narrowest of them. Under LONG_RUNS the write engine may hold
# a slice for 15 cycles, longer than a copy, so that one context's slice can
# run while the other's is copied.
[tasks]
prove safety
order
bound
reach
ctx_order
ctx_bound
ctx_reach
ctx_reach_fault
ctx_reach_ok
ctx_pair
ctx_prove
ctx_bound_prove

[options]
prove: mode prove
prove: depth 3
order: mode bmc
order: depth 40
bound: mode bmc
bound: depth 60
reach: mode cover
reach: vcd off
reach: depth 64
ctx_order: mode bmc
ctx_order: depth 36
ctx_bound: mode bmc
ctx_bound: depth 72
ctx_reach: mode cover
ctx_reach: vcd off
ctx_reach: depth 70
ctx_reach_fault: mode cover
ctx_reach_fault: vcd off
ctx_reach_fault: depth 70
ctx_reach_ok: mode cover
ctx_reach_ok: vcd off
ctx_reach_ok: depth 120
ctx_pair: mode bmc
ctx_pair: depth 115
ctx_prove: mode prove
ctx_prove: depth 3
ctx_bound_prove: mode prove
ctx_bound_prove: depth 4

[engines]
prove: smtbmc yices
order: abc bmc3
bound: abc bmc3
reach: smtbmc bitwuzla
ctx_order: abc bmc3
ctx_bound: abc bmc3
ctx_reach: smtbmc yices
ctx_reach_fault: smtbmc yices
ctx_reach_ok: smtbmc yices
ctx_pair: smtbmc yices
ctx_prove: smtbmc yices
ctx_bound_prove: smtbmc yices

[script]
prove: read_slang -D FORMAL -D SAFETY_ONLY -I . --top job_sched_formal desc_check_abstract.v ram_abstract.v vmd_job_fetch.v vmd_job_store.v vmd_job_pick.v vmd_job_slot.v vmd_job_record.v vmd_job_cpl.v vmd_job_sched.v job_sched_formal.sv
order: read_slang -D FORMAL -I . --top job_sched_formal desc_check_abstract.v ram_abstract.v vmd_job_fetch.v vmd_job_store.v vmd_job_pick.v vmd_job_slot.v vmd_job_record.v vmd_job_cpl.v vmd_job_sched.v job_sched_formal.sv
reach: read_slang -D FORMAL -I . --top job_sched_formal desc_check_abstract.v ram_abstract.v vmd_job_fetch.v vmd_job_store.v vmd_job_pick.v vmd_job_slot.v vmd_job_record.v vmd_job_cpl.v vmd_job_sched.v job_sched_formal.sv
bound: read_slang -D FORMAL -D PROMPT -I . --top job_sched_formal desc_check_abstract.v ram_abstract.v vmd_job_fetch.v vmd_job_store.v vmd_job_pick.v vmd_job_slot.v vmd_job_record.v vmd_job_cpl.v vmd_job_sched.v job_sched_formal.sv
ctx_order: read_slang -D FORMAL -D TWO_CONTEXTS -I . --top job_sched_formal desc_check_abstract.v ram_abstract.v vmd_job_fetch.v vmd_job_store.v vmd_job_pick.v vmd_job_slot.v vmd_job_record.v vmd_job_cpl.v vmd_job_sched.v job_sched_formal.sv
ctx_reach: read_slang -D FORMAL -D TWO_CONTEXTS -D PROMPT -D LONG_RUNS -D NO_ERRORS -D COVER_CONTEXTS -I . --top job_sched_formal desc_check_abstract.v ram_abstract.v vmd_job_fetch.v vmd_job_store.v vmd_job_pick.v vmd_job_slot.v vmd_job_record.v vmd_job_cpl.v vmd_job_sched.v job_sched_formal.sv
ctx_reach_fault: read_slang -D FORMAL -D TWO_CONTEXTS -D PROMPT -D COVER_FAULT -I . --top job_sched_formal desc_check_abstract.v ram_abstract.v vmd_job_fetch.v vmd_job_store.v vmd_job_pick.v vmd_job_slot.v vmd_job_record.v vmd_job_cpl.v vmd_job_sched.v job_sched_formal.sv
ctx_reach_ok: read_slang -D FORMAL -D TWO_CONTEXTS -D PROMPT -D NO_ERRORS -D CALM -D COVER_PAIR -I . --top job_sched_formal desc_check_abstract.v ram_abstract.v vmd_job_fetch.v vmd_job_store.v vmd_job_pick.v vmd_job_slot.v vmd_job_record.v vmd_job_cpl.v vmd_job_sched.v job_sched_formal.sv
ctx_pair: read_slang -D FORMAL -D TWO_CONTEXTS -D PROMPT -D NO_ERRORS -D CALM -I . --top job_sched_formal desc_check_abstract.v ram_abstract.v vmd_job_fetch.v vmd_job_store.v vmd_job_pick.v vmd_job_slot.v vmd_job_record.v vmd_job_cpl.v vmd_job_sched.v job_sched_formal.sv
ctx_prove: read_slang -D FORMAL -D TWO_CONTEXTS -D SAFETY_ONLY -D LONG_RUNS -I . --top job_sched_formal desc_check_abstract.v ram_abstract.v vmd_job_fetch.v vmd_job_store.v vmd_job_pick.v vmd_job_slot.v vmd_job_record.v vmd_job_cpl.v vmd_job_sched.v job_sched_formal.sv
ctx_bound_prove: read_slang -D FORMAL -D TWO_CONTEXTS -D SAFETY_ONLY -D PROMPT -D LONG_RUNS -I . --top job_sched_formal desc_check_abstract.v ram_abstract.v vmd_job_fetch.v vmd_job_store.v vmd_job_pick.v vmd_job_slot.v vmd_job_record.v vmd_job_cpl.v vmd_job_sched.v job_sched_formal.sv
ctx_bound: read_slang -D FORMAL -D TWO_CONTEXTS -D PROMPT -I . --top job_sched_formal desc_check_abstract.v ram_abstract.v vmd_job_fetch.v vmd_job_store.v vmd_job_pick.v vmd_job_slot.v vmd_job_record.v vmd_job_cpl.v vmd_job_sched.v job_sched_formal.sv
prep -top job_sched_formal
memory_map
techmap t:$shiftx
setundef -anyseq
opt_clean

[files]
../../../rtl/vmd_defs.vh
../../../rtl/vmd_job_fetch.v
../../../rtl/vmd_job_store.v
../../../rtl/vmd_job_pick.v
../../../rtl/vmd_job_slot.v
../../../rtl/vmd_job_record.v
../../../rtl/vmd_job_cpl.v
../../../rtl/vmd_job_sched.v
desc_check_abstract.v
ram_abstract.v
job_sched_formal.sv
