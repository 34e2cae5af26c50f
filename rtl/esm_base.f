+incdir+rtl/include
+incdir+rtl/build/base
rtl/common/esm_rst_sync.v
rtl/common/esm_skid.v
rtl/common/esm_fifo.v
rtl/common/esm_cmul2.v
rtl/common/esm_cmul3.v
rtl/common/esm_ram_sp.v
rtl/common/esm_ram_1r1w.v
rtl/slice/esm_ingest.v
rtl/slice/esm_demap.v
