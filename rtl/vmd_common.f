rtl/vmd_reset_sync.v
rtl/vmd_fifo.v
rtl/vmd_ram_sp.v
rtl/vmd_ram_1r1w.v
rtl/vmd_fakeram7_256x256.v
rtl/vmd_fakeram7_64x256.v
rtl/vmd_fakeram7_128x64.v
rtl/vmd_fakeram7_256x32.v
rtl/vmd_fakeregfile_128x64.v
rtl/vmd_fakeregfile_64x64.v
rtl/vmd_fakeregfile_32x46.v
rtl/vmd_rsqrt.v
