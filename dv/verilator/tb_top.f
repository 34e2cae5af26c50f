dv/verilator/tb_top.vlt
--hierarchical
--output-groups 32
-MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1 VM_HIER_VERILATOR=dv/verilator/hier_verilator.sh"
