+incdir+rtl/include
+incdir+rtl/build/full
dv/unit/cal/tb_esm_cal.sv
