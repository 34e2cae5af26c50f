# Launch stage: readout PRBs launched one period apart from the record start, backlog launches only
# from the candidate and never within a PRB period of another launch, each launch read and handed on intact
# Records as the timeline gives them, at most three PRBs per readout, 8-bit time base
# prove: unbounded, k-induction of depth 2 with the invariants in the harness; cover: bounded, depth 130
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 130

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang esm_sched_queue.v esm_sched_launch.v launch_formal.sv --top launch_formal
prep -top launch_formal
memory_map

[files]
../../../rtl/include/esm_params.vh
../../../rtl/include/esm_desc.vh
../../../rtl/include/esm_tag.vh
../../../rtl/include/esm_timing.vh
../../../rtl/sched/esm_sched_queue.v
../../../rtl/sched/esm_sched_launch.v
launch_formal.sv
