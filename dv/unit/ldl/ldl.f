+incdir+rtl/include
+incdir+rtl/build/full
dv/unit/ldl/tb_esm_ldl.sv
