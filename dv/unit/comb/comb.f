+incdir+rtl/include
+incdir+rtl/build/full
dv/unit/comb/tb_esm_comb.sv
