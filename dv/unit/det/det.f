+incdir+rtl/include
+incdir+rtl/build/full
dv/unit/det/tb_esm_det.sv
