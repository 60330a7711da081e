dv/checkers/vmd_demapper_checker.sv
dv/checkers/vmd_demapper_monitor.sv
dv/checkers/vmd_demapper_bind.sv
