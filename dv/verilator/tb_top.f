dv/verilator/tb_top.vlt
--output-groups 32
-MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1"
