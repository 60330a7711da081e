rtl/vmd_chan_buf.v
rtl/vmd_chan_peak.v
rtl/vmd_chan_noise.v
rtl/vmd_chan_norm.v
rtl/vmd_data_lane.v
rtl/vmd_chan_cond.v
