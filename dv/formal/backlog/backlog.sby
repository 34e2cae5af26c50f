# Backlog regions: every filled PRB released once, in order, or counted as discarded
# Three regions of up to 16 PRBs, full field widths
# prove: unbounded, abc pdr; cover: bounded, depth 100
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 100

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang esm_sched_backlog.v backlog_formal.sv --top backlog_formal
prep -top backlog_formal
memory_map

[files]
../../../rtl/include/esm_params.vh
../../../rtl/include/esm_desc.vh
../../../rtl/include/esm_tag.vh
../../../rtl/sched/esm_sched_backlog.v
backlog_formal.sv
