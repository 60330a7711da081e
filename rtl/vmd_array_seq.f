rtl/vmd_seq_job_fields.v
rtl/vmd_seq_next_symbol.v
rtl/vmd_seq_data_req.v
rtl/vmd_seq_items.v
rtl/vmd_seq_equalize.v
rtl/vmd_seq_iterate.v
rtl/vmd_seq_slots.v
rtl/vmd_seq_pass.v
rtl/vmd_seq_gram.v
rtl/vmd_seq_issue.v
rtl/vmd_array_seq.v
