dv/tb/vmd_tb_pkg.sv
dv/tb/vmd_axi_mem.sv
