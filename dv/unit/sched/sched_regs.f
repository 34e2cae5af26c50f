+incdir+rtl/include
+incdir+rtl/build/full
dv/unit/sched/tb_esm_sched_regs.sv
