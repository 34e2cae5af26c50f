+incdir+rtl/include
+incdir+rtl/build/full
dv/unit/export/tb_esm_export.sv
