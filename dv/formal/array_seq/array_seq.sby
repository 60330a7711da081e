[tasks]
order
bound
reach

[options]
order: mode bmc
order: depth 20
bound: mode bmc
bound: depth 42
reach: mode cover
reach: depth 40

[engines]
smtbmc yices

[script]
order: read_slang -I . -G BOUND=0 --top array_seq_formal vmd_seq_job_fields.v vmd_seq_next_symbol.v vmd_seq_data_req.v vmd_seq_items.v vmd_seq_equalize.v vmd_seq_iterate.v vmd_seq_slots.v vmd_seq_pass.v vmd_seq_gram.v vmd_seq_issue.v vmd_array_seq.v array_seq_formal.sv
reach: read_slang -I . -G EAGER=1 --top array_seq_formal vmd_seq_job_fields.v vmd_seq_next_symbol.v vmd_seq_data_req.v vmd_seq_items.v vmd_seq_equalize.v vmd_seq_iterate.v vmd_seq_slots.v vmd_seq_pass.v vmd_seq_gram.v vmd_seq_issue.v vmd_array_seq.v array_seq_formal.sv
bound: read_slang -I . -G BOUND=40 --top array_seq_formal vmd_seq_job_fields.v vmd_seq_next_symbol.v vmd_seq_data_req.v vmd_seq_items.v vmd_seq_equalize.v vmd_seq_iterate.v vmd_seq_slots.v vmd_seq_pass.v vmd_seq_gram.v vmd_seq_issue.v vmd_array_seq.v array_seq_formal.sv
hierarchy -top array_seq_formal
flatten
opt_clean -purge
prep -top array_seq_formal
opt -full
techmap -map desc_select.v
opt -full
opt_clean -purge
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
