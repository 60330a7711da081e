rtl/vmd_iter_gram.v
rtl/vmd_iter_step_lane.v
rtl/vmd_iter_report_lane.v
rtl/vmd_iter_gamma.v
rtl/vmd_iter_param.v
rtl/vmd_iter_lane.v
rtl/vmd_iter_route.v
rtl/vmd_iter_rows.v
rtl/vmd_iter_update.v
rtl/vmd_iter_ctrl.v
