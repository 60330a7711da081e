dv/checkers/vmd_ldl_solver_checker.sv
dv/checkers/vmd_ldl_solver_bind.sv
