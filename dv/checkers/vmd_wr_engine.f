dv/checkers/vmd_axi_wr_checker.sv
dv/checkers/vmd_wr_engine_checker.sv
dv/checkers/vmd_wr_engine_bind.sv
