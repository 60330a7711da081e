dv/checkers/vmd_axil_checker.sv
dv/checkers/vmd_regs_checker.sv
dv/checkers/vmd_regs_page_checker.sv
dv/checkers/vmd_regs_bind.sv
