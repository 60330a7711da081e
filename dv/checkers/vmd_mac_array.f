dv/checkers/vmd_mac_array_checker.sv
dv/checkers/vmd_mac_array_bind.sv
