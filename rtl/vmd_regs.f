rtl/vmd_regs_page.v
rtl/vmd_regs.v
