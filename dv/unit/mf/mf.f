+incdir+rtl/include
+incdir+rtl/build/full
dv/unit/mf/tb_esm_mf.sv
