# SINR factor reads: every request asks for the word that follows the request of the cycle before if that
# was granted (word 0 after word 13), the same word otherwise, or word 0 after an occasion start
# Three engines; engines, code conversion and beat queue replaced by free values
# prove: unbounded, abc pdr; cover: bounded, depth 40
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang sinr_stubs.sv esm_sinr_group.v esm_sinr.v sinr_order_formal.sv --top sinr_order_formal
prep -top sinr_order_formal -flatten
setundef -undriven -anyseq
memory_map

[files]
../../../rtl/include/esm_params.vh
../../../rtl/include/esm_factor.vh
../../../rtl/include/esm_tuser.vh
../../../rtl/core/esm_sinr_group.v
../../../rtl/core/esm_sinr.v
sinr_stubs.sv
sinr_order_formal.sv
