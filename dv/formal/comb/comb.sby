# Combining network: no tag lost, duplicated or reordered, exponent kept, 4 slices, k-induction depth 24
[options]
mode prove
depth 24

[engines]
smtbmc yices

[script]
read_slang esm_comb_node.v esm_comb.v comb_formal.sv --top comb_formal
prep -top comb_formal

[files]
../../../rtl/include/esm_params.vh
../../../rtl/include/esm_tag.vh
../../../rtl/include/esm_link.vh
../../../rtl/core/esm_comb_node.v
../../../rtl/core/esm_comb.v
comb_formal.sv
