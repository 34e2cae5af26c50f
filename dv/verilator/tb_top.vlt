`verilator_config

// Keep the repeated units out of line, which shrinks the generated code by about a fifth
no_inline -module "esm_fft"
no_inline -module "esm_demap"
no_inline -module "esm_mf"
no_inline -module "esm_chest_smooth"
no_inline -module "esm_ram_sp"
no_inline -module "esm_ram_1r1w"
no_inline -module "esm_cmul2"
no_inline -module "esm_cmul3"

// The testbench and its checkers compare narrow fields with integer expressions
lint_off -rule WIDTHEXPAND -file "dv/tb/*"
lint_off -rule WIDTHEXPAND -file "dv/checkers/esm_readiness_chk.sv"
