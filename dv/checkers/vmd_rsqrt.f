dv/checkers/vmd_rsqrt_checker.sv
dv/checkers/vmd_rsqrt_bind.sv
