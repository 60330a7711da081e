rtl/vmd_sinr_report.v
