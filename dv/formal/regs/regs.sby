# Descriptor banks: the active bank moves only at a slot strobe that the scheduler accepts, only to a
# committed shadow and at every accepted strobe that finds one,
# a committed, active or retiring bank is never written, and a bank holds its contents between writes
# Full register file with the table RAMs and the commit checks replaced by free values (the table
# comparison feeds only the commit checks and is stubbed with them)
# prove: unbounded, abc pdr; desc: unbounded, k-induction of depth 2; covers: bounded, depths 60 and 10
[tasks]
prove
desc
cover
desc_cover

[options]
prove: mode prove
desc: mode prove
desc: depth 2
cover: mode cover
cover: depth 60
desc_cover: mode cover
desc_cover: depth 10

[engines]
prove: abc pdr
desc: smtbmc yices
cover: smtbmc yices
desc_cover: smtbmc yices

[script]
prove: read_slang regs_stubs.sv esm_regs_desc.v esm_regs_events.v esm_regs_opt.v esm_regs_tables.v esm_regs_write.v esm_regs_read.v esm_regs_bank.v esm_regs.v regs_formal.sv --top regs_formal
cover: read_slang regs_stubs.sv esm_regs_desc.v esm_regs_events.v esm_regs_opt.v esm_regs_tables.v esm_regs_write.v esm_regs_read.v esm_regs_bank.v esm_regs.v regs_formal.sv --top regs_formal
desc: read_slang esm_regs_desc.v regs_desc_formal.sv --top regs_desc_formal
desc_cover: read_slang esm_regs_desc.v regs_desc_formal.sv --top regs_desc_formal
prep
memory_map

[files]
../../../rtl/include/esm_params.vh
../../../rtl/include/esm_desc.vh
../../../rtl/include/esm_timing.vh
../../../rtl/include/esm_regmap.vh
../../../rtl/include/esm_regs_words.vh
../../../rtl/build/full/esm_build.vh
../../../rtl/regs/esm_regs_desc.v
../../../rtl/regs/esm_regs_opt.v
../../../rtl/regs/esm_regs_events.v
../../../rtl/regs/esm_regs_tables.v
../../../rtl/regs/esm_regs_write.v
../../../rtl/regs/esm_regs_read.v
../../../rtl/regs/esm_regs_bank.v
../../../rtl/regs/esm_regs.v
regs_stubs.sv
regs_formal.sv
regs_desc_formal.sv
