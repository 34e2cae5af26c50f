`verilator_config

// Verilate and compile the slice once for its sixteen instances
hier_block -module "esm_slice"

// Keep the repeated units out of line, so that settle and reset code is generated once per module
no_inline -module "esm_fft"
no_inline -module "esm_demap"
no_inline -module "esm_mf"
no_inline -module "esm_chest_smooth"
no_inline -module "esm_calacc"
no_inline -module "esm_rbslice"
no_inline -module "esm_sinr_engine"
no_inline -module "esm_ldl_mac"
no_inline -module "esm_comb_node"
no_inline -module "esm_ram_sp"
no_inline -module "esm_ram_1r1w"
no_inline -module "esm_cmul2"
no_inline -module "esm_cmul3"

// Leave the constant tables and the SRAM models uncounted, since the coverage figures exclude them
coverage_off -file "rtl/tables/*"
coverage_off -file "rtl/common/macros/*"

// The testbench and its checkers compare narrow fields with integer expressions
lint_off -rule WIDTHEXPAND -file "dv/tb/*"
lint_off -rule WIDTHEXPAND -file "dv/checkers/esm_readiness_chk.sv"
