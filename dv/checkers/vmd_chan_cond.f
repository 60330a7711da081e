dv/checkers/vmd_chan_cond_checker.sv
dv/checkers/vmd_chan_cond_bind.sv
