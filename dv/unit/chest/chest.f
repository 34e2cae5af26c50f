+incdir+rtl/include
+incdir+rtl/build/full
dv/unit/chest/tb_esm_chest.sv
