dv/checkers/vmd_fifo_checker.sv
dv/checkers/vmd_common_bind.sv
