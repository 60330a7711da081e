rtl/vmd_desc_check.v
rtl/vmd_job_fetch.v
rtl/vmd_job_store.v
rtl/vmd_job_pick.v
rtl/vmd_job_slot.v
rtl/vmd_job_record.v
rtl/vmd_job_cpl.v
rtl/vmd_job_sched.v
