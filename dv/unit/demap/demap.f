+incdir+rtl/include
+incdir+rtl/build/full
dv/unit/demap/tb_esm_demap.sv
