dv/checkers/vmd_array_seq_checker.sv
dv/checkers/vmd_array_seq_bind.sv
