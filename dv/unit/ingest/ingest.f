+incdir+rtl/include
+incdir+rtl/build/full
dv/unit/ingest/tb_esm_ingest.sv
