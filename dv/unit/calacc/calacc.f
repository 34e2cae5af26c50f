+incdir+rtl/include
+incdir+rtl/build/full
dv/unit/calacc/tb_esm_calacc.sv
