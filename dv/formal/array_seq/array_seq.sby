# The order and proof tasks let every unit answer at any time; the others answer
# at once. Job 33 is direct at 2 layers, 1 PRB and one data symbol. The unbounded
# proof does not close (see the known failures). The BMC tasks run abc bmc3 on the
# proof task's AIGER model, in which every undefined bit is a free input.
[tasks]
order aiger
proof aiger
bound aiger
pair aiger
pair_reach
reach

[options]
order: mode bmc
order: depth 20
proof: mode prove
bound: mode bmc
bound: depth 42
pair: mode bmc
pair: depth 34
pair_reach: mode cover
pair_reach: depth 27
reach: mode cover
reach: depth 40

[engines]
proof: abc pdr
order: abc bmc3
bound: abc bmc3
pair: abc bmc3
reach: smtbmc yices
pair_reach: smtbmc yices

[script]
order: read_slang -I . -G BOUND=0 -G JOBS=1 --top array_seq_formal vmd_seq_job_fields.v vmd_seq_next_symbol.v vmd_seq_data_req.v vmd_seq_items.v vmd_seq_equalize.v vmd_seq_iterate.v vmd_seq_slots.v vmd_seq_pass.v vmd_seq_gram.v vmd_seq_issue.v vmd_array_seq.v array_seq_formal.sv
proof: read_slang -I . -G BOUND=0 -G JOBS=2 --top array_seq_formal vmd_seq_job_fields.v vmd_seq_next_symbol.v vmd_seq_data_req.v vmd_seq_items.v vmd_seq_equalize.v vmd_seq_iterate.v vmd_seq_slots.v vmd_seq_pass.v vmd_seq_gram.v vmd_seq_issue.v vmd_array_seq.v array_seq_formal.sv
bound: read_slang -I . -G BOUND=40 -G JOBS=1 --top array_seq_formal vmd_seq_job_fields.v vmd_seq_next_symbol.v vmd_seq_data_req.v vmd_seq_items.v vmd_seq_equalize.v vmd_seq_iterate.v vmd_seq_slots.v vmd_seq_pass.v vmd_seq_gram.v vmd_seq_issue.v vmd_array_seq.v array_seq_formal.sv
pair: read_slang -I . -G BOUND=32 -G JOBS=2 -G FIXED_JOB=33 --top array_seq_formal vmd_seq_job_fields.v vmd_seq_next_symbol.v vmd_seq_data_req.v vmd_seq_items.v vmd_seq_equalize.v vmd_seq_iterate.v vmd_seq_slots.v vmd_seq_pass.v vmd_seq_gram.v vmd_seq_issue.v vmd_array_seq.v array_seq_formal.sv
pair_reach: read_slang -I . -G EAGER=1 -G JOBS=2 -G FIXED_JOB=33 --top array_seq_formal vmd_seq_job_fields.v vmd_seq_next_symbol.v vmd_seq_data_req.v vmd_seq_items.v vmd_seq_equalize.v vmd_seq_iterate.v vmd_seq_slots.v vmd_seq_pass.v vmd_seq_gram.v vmd_seq_issue.v vmd_array_seq.v array_seq_formal.sv
reach: read_slang -I . -G EAGER=1 -G JOBS=1 --top array_seq_formal vmd_seq_job_fields.v vmd_seq_next_symbol.v vmd_seq_data_req.v vmd_seq_items.v vmd_seq_equalize.v vmd_seq_iterate.v vmd_seq_slots.v vmd_seq_pass.v vmd_seq_gram.v vmd_seq_issue.v vmd_array_seq.v array_seq_formal.sv
hierarchy -top array_seq_formal
flatten
opt_clean -purge
prep -top array_seq_formal
opt -full
techmap -map desc_select.v
opt -full
opt_clean -purge
aiger: memory_map -formal
aiger: techmap
aiger: opt -fast
aiger: setundef -anyseq
stat

[files]
../../../rtl/vmd_defs.vh
../../../rtl/vmd_seq_item.vh
../../../rtl/vmd_seq_job_fields.v
../../../rtl/vmd_seq_next_symbol.v
../../../rtl/vmd_seq_data_req.v
../../../rtl/vmd_seq_items.v
../../../rtl/vmd_seq_equalize.v
../../../rtl/vmd_seq_iterate.v
../../../rtl/vmd_seq_slots.v
../../../rtl/vmd_seq_pass.v
../../../rtl/vmd_seq_gram.v
../../../rtl/vmd_seq_issue.v
../../../rtl/vmd_array_seq.v
array_seq_formal.sv
desc_select.v
