+incdir+rtl/include
+incdir+rtl/build/full
dv/unit/fft/tb_esm_fft.sv
