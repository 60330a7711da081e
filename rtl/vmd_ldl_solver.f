rtl/vmd_recip.v
rtl/vmd_ldl_partial.v
rtl/vmd_ldl_mul.v
rtl/vmd_cmac.v
rtl/vmd_ldl_lane.v
rtl/vmd_ldl_report.v
rtl/vmd_ldl_diag.v
rtl/vmd_ldl_prep.v
rtl/vmd_ldl_core.v
rtl/vmd_ldl_input.v
rtl/vmd_ldl_ainv_buf.v
rtl/vmd_ldl_solver.v
