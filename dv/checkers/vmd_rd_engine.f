dv/checkers/vmd_axi_rd_checker.sv
dv/checkers/vmd_rd_engine_checker.sv
dv/checkers/vmd_rd_realign_checker.sv
dv/checkers/vmd_sample_buf_checker.sv
dv/checkers/vmd_rd_engine_bind.sv
