dv/checkers/vmd_sinr_report_checker.sv
dv/checkers/vmd_sinr_report_bind.sv
