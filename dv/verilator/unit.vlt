`verilator_config

// Leave the constant tables and the SRAM models uncounted, since the coverage figures exclude them
coverage_off -file "rtl/tables/*"
coverage_off -file "rtl/common/macros/*"
