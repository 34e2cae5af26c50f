dv/verilator/tb_top.vlt
-CFLAGS -O0
