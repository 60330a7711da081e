rtl/vmd_rd_splitter.v
rtl/vmd_rd_realign.v
rtl/vmd_rd_engine.v
rtl/vmd_sample_buf.v
