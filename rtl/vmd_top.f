// Velletri-MUD shipped build (64 PEs)
-f rtl/vmd_common.f
-f rtl/vmd_regs.f
-f rtl/vmd_job_sched.f
-f rtl/vmd_rd_engine.f
-f rtl/vmd_wr_engine.f
-f rtl/vmd_chan_cond.f
-f rtl/vmd_mac_array.f
-f rtl/vmd_array_seq.f
-f rtl/vmd_ldl_solver.f
-f rtl/vmd_iter_ctrl.f
-f rtl/vmd_sinr_report.f
-f rtl/vmd_demapper.f
rtl/vmd_top.v
