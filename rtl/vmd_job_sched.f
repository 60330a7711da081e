rtl/vmd_desc_check.v
rtl/vmd_job_sched.v
