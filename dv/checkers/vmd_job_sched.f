dv/checkers/vmd_job_sched_checker.sv
dv/checkers/vmd_job_sched_bind.sv
