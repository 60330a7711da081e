dv/checkers/vmd_iter_ctrl_checker.sv
dv/checkers/vmd_iter_ctrl_bind.sv
