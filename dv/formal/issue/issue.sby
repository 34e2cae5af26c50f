# RE issue: every launched PRB issues its twelve REs in order, at the fixed offsets, with its own tag and control
# Jobs one PRB period apart, full field widths
# prove: unbounded, k-induction of depth 50 (longer than the 46-cycle life of a job); cover: bounded, depth 80
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 50
cover: mode cover
cover: depth 80

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang esm_sched_issue.v issue_formal.sv --top issue_formal
prep -top issue_formal
memory_map

[files]
../../../rtl/include/esm_params.vh
../../../rtl/include/esm_desc.vh
../../../rtl/include/esm_tag.vh
../../../rtl/include/esm_timing.vh
../../../rtl/sched/esm_sched_issue.v
issue_formal.sv
