[options]
mode bmc
depth 60

[engines]
smtbmc yices

[script]
read_slang -I . -G BOUND=0 --top array_seq_formal vmd_seq_job_fields.v vmd_seq_next_symbol.v vmd_seq_data_req.v vmd_seq_items.v vmd_seq_issue.v vmd_array_seq.v array_seq_formal.sv
prep -top array_seq_formal

[files]
../../../rtl/vmd_defs.vh
../../../rtl/vmd_seq_job_fields.v
../../../rtl/vmd_seq_next_symbol.v
../../../rtl/vmd_seq_data_req.v
../../../rtl/vmd_seq_items.v
../../../rtl/vmd_seq_issue.v
../../../rtl/vmd_array_seq.v
array_seq_formal.sv
