rtl/vmd_llr_calc.v
rtl/vmd_est_fifo.v
rtl/vmd_demapper.v
