rtl/vmd_regs.v
