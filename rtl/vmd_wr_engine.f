rtl/vmd_wr_job_table.v
rtl/vmd_wr_lane.v
rtl/vmd_wr_stage.v
rtl/vmd_wr_addr.v
rtl/vmd_wr_resp.v
rtl/vmd_wr_axi.v
rtl/vmd_wr_engine.v
