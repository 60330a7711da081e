dv/checkers/vmd_top_checker.sv
dv/checkers/vmd_top_bind.sv
