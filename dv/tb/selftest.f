+incdir+dv/tb
dv/tb/esm_regs_pkg.sv
dv/tb/esm_tb_if.sv
dv/tb/esm_tb_map_pkg.sv
dv/tb/esm_tb_pkg.sv
dv/tb/tb_top_selftest.sv
