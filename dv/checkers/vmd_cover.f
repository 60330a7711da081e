dv/checkers/vmd_cover_checker.sv
dv/checkers/vmd_cover_bind.sv
