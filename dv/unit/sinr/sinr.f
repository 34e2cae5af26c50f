+incdir+rtl/include
+incdir+rtl/build/full
dv/unit/sinr/tb_esm_sinr.sv
