dv/unit/common/tb_esm_fifo.sv
dv/unit/common/tb_esm_skid.sv
dv/unit/common/tb_esm_ram.sv
dv/unit/common/tb_esm_cmul.sv
