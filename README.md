# Estragon-MIMO

Estragon-MIMO is a 64-antenna, 16-layer massive-MIMO uplink detector for the
TDD radio ASIC of a 64T64R base station. It takes time-domain samples from the
deframer on sixteen four-antenna ports and delivers regularized zero-forcing
layer estimates, one resource element of 16 layers per beat, to the demapper.
The RTL is Verilog-2005 and the testbench SystemVerilog, for one clock at
491.52 MHz on ASAP7. This is release 1.0, and the ID register reads
version `0x10`.

```
 s_ant0..15 ──► ┌──────────────── slice (x16) ─────────────────┐
 (4 antennas     │ ingest ─► FFT ─► RE demapper ─┬─► estimator  │
  per port)      │  gain,    two     normalize,  │   (H RAM)    │
                 │  CP       paths   RE buffer   │      │ H     │
                 │                               └─► matched ◄──┘
                 │                                   filter     │
                 └─────────────────────────────────────┬────────┘
                                                       │ link words
 slot_strobe ─► slot scheduler ──tags──► combining network (16-way tree,
                      ▲                  tag check, noise sum)
 s_axil ──────► register file                 │ Gram        │ H^H y
                (descriptor banks,            ▼             ▼
                 counters, irq)         LDL^H engine ──► detection engine ──► m_layer
                                        (factor RAM)     (output queues)      (512-bit
                                              │                               AXI4-Stream)
                                              └──► SINR unit ──────────────► m_sinr
 slices ──readback bus──► readback mux ──► calibration (response RAM, sweeps,
                                      │     correction RAM)
                                      └──► export ──────────────────────────► m_axi
```

The SINR unit, calibration and export are build options. The full build has
all three and the base build none.

## Features

Built and tested in the full and base builds:

- sixteen slices of ingest (slot alignment with a 64-cycle window, per-antenna
  gain and saturation counts, antenna mask, CP removal, misalignment drop and
  count), two-path streaming FFT at 1024, 2048 and 4096 points switched per
  symbol with block floating point, RE demapper with the three-region
  pre-pilot RE buffer, channel estimator (comb 2 and 4, frequency and time
  cover codes, pilot hold RAM, 7-tap smoothing with allocation-edge
  coefficient sets, per-PRB noise) and 32-MAC matched filter;
- the combining network with int28 lanes, exponent alignment, a tag check
  against the scheduler and the incomplete flag;
- the regularized LDL^H engine (42 interleaved single-PRB engines, reciprocal
  seed table with Newton steps, pivot floor, double-banked factor RAM with
  reset-cleared valid bits);
- the detection engine (forward and back substitution at one RE every two
  cycles, PRB peak exponent, 16-bit rounding, a live queue of 144 beats for
  the 256-cycle skid budget and a credit-based backlog queue, the null beat
  that closes a cut packet, flush at a datapath reset);
- the slot scheduler (central timeline, lockstep RE issue, paced backlog drain
  outside the live and pilot windows) and the register file (AXI4-Lite,
  descriptor banks with commit checks including the transition check,
  counters, sticky status and interrupt, datapath reset sequence).

Built and tested in the full build only:

- the SINR unit (L^-1 and the diagonal of the regularized inverse from every
  factor, per-layer SINR in 1/256 dB with the pivot-floor flags, one PRB per
  24 cycles, drop and count when held off past the bank's reuse);
- reciprocity calibration (per-slice accumulation of the stepped comb
  responses per subband, a valid bit per transmitting group and receiving
  slice, Gauss-Seidel sweeps with the reference antenna held at 1, each
  followed by a common-mode correction, reciprocals
  from a seed table and Newton steps, a failed solve without an anchor or
  with a silent reference that keeps the corrections, double-buffered
  corrections, status and corrections in a register window, and solved and
  skipped events that software clears without stopping a run);
- channel export (each occasion's H from all slices over the readback bus,
  multiplied by the corrections of the PRB's subband, 4 KB records and
  exponent tables in a ring of regions, 16-beat bursts, overtaking checked
  PRB by PRB, write errors counted).

In the base build their ports are idle and their registers read as zero, and
the ID register reports the options of the build. `doc/known_issues.rst`
lists every open point.

## Documents

| Document | Contents |
| --- | --- |
| `doc/specification.rst` | units, timeline, RE schedule, memories, budgets, errors, resets |
| `doc/interface.rst` | ports, TUSER layouts, registers, bank states, concurrent requests |
| `doc/numerics.rst` | number formats at the unit boundaries |
| `doc/units/*.rst` | one document per unit, with its internal numerics |
| `doc/design_review.rst` | review findings, fixes and covering tests |
| `doc/test_plan.rst` | unit and top-level tests, formal proofs, cover points |
| `doc/known_issues.rst` | failing tests, missed targets, features not built |
| `sw/esm_regs.h` | C register header |
| `syn/README.rst` | constraints and per-unit synthesis results |
| `tools/README.rst` | the synthesis, layout, simulation and equivalence tools, their versions and the step each runs |

## Building and testing

You need Verilator 5, slang, SymbiYosys with Yices, Python 3 with NumPy and
SciPy, and the team's synthesis and simulation tools, which are named in
`tools/README.rst`. The test command is `make test`. CI runs `bash .ci/run`,
which installs the Python packages, starts `make lint elab` in the
background, runs the tests, the proofs and the planted faults from one job
pool (`make test CHECKS=formal,mutants`, as many jobs at a time as `nproc`
gives) and then merges the coverage that the Verilator tests of that pool
wrote (`make coverage COVERAGE_REUSE=1`). It ends with the closing line of
the tests. The top-level tests share one compiled image of the top
testbench per build (`SIM_CACHE`, by default `build/sim_cache`) and one
model run per case (`build/model_cache`). Jobs start longest first by the
times in `dv/job_times.tsv`, and a top-level simulation whose printed cycle
count stays unchanged for 300 s is stopped, run once more without the
shared image and failed if it stalls again. The test plan's "Run time in
CI" gives the details.

The CI figures below come from `bash .ci/run` on a fresh clone with
`CI=true` and an empty `HOME`, with nothing else running on the machine.
Each run passed its 235 tests, 13 proofs and 45 planted faults (2 more are
waived), lint, elaboration and coverage.

| Cores | Run time | Job pool, job time | Outside the pool | Commit |
| --- | --- | --- | --- | --- |
| 2 (`taskset -c 0,1 bash .ci/run`) | 79 minutes | 4,745 s, 158 minutes of job time | installs 1 s, lint and elaboration 0 s after the pool, coverage merge 1 s | `6d921f9` |
| 8 (`bash .ci/run`) | 20 minutes | 1,208 s | installs 2 s, lint and elaboration 0 s after the pool, coverage merge 1 s | `57397db` |

The ten longest jobs of the 2-core run were `top_one_symbol_vl` (486 s),
`proof_issue_prove` (451 s), `top_commit_codes` (238 s),
`top_slot_1024c4_4096c1` (198 s), `top_slot_1024c2_rejected` (141 s),
`top_cal_position` (139 s), `top_random_v3_4096_s9_ready` (138 s),
`top_random_v2_2048_s40` (137 s), `top_random_v3_c4_s5` (136 s) and
`top_random_v3_4096_s7` (124 s). `.ci/run` prints this list and the time of
each step outside the pool. The three tests of the skid budget and of
BUSY (`top_holdoff_phases`, `top_cal_busy` and `det_budget_s4`) took 97 s of
job time in it. The test plan's "Run time in CI" keeps the earlier runs and
compares this one with them. The sources of the 8-core run differ from
those of the 2-core run only in documents and in the job order that was
written from the 2-core run.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the full and base builds |
| `make elab` | synthesis lint of both builds: no latch, loop, undriven or multiply driven net |
| `make test` | every test of `dv/tests.list` (unit, model and top-level), ending with `N passed, N failed` |
| `make test CHECKS=formal,mutants` | the same, with the proofs and the planted faults in the same job pool |
| `make formal` | the SymbiYosys proofs of `dv/formal` (combining tags, pre-pilot buffer release, bank swaps, the SINR reader's word order) |
| `make mutants` | the 47 planted faults of `dv/mutants/mutants.tsv` (deliberate test bugs, each applied to a copy of the tree): 44 to be killed by their test, 1 proved equivalent, 2 waived |
| `make coverage` | line and branch coverage of the tests that run under Verilator, per unit and in total, against 90%, and the test plan's cover points over the top-level tests that passed, failing on a point not hit. `COVERAGE_REUSE=1` merges the files of a `VSIM_COVERAGE=1 make test` run instead of running the tests |
| `make synth UNIT=...` | synthesis of one unit at the slow corner against `syn/esm.sdc` |
| `make synth`, `make synth BUILD=base` | bottom-up synthesis of `esm_top`: each unit once, then the top with timing models of the units, outside CI (`syn/README.rst`, Whole block) |
| `make sim TB=... F=...` | one testbench in the simulator (`RANDOM_INIT=N` starts the design from a random state) |
| `make pnr UNIT=...` | synthesis, layout and layout checks of one unit, and equivalence of its routed netlist with the RTL, outside CI (`syn/README.rst`, Layout) |
| `make gls UNIT=...` | the shortest top-level case with one unit's synthesized netlist in place of its RTL, and that netlist started from X, outside CI |
| `make gls-block` | the whole-block netlist of a `make synth` run started from X, and the shortest top-level case on it, outside CI; it runs out of memory on this machine (`syn/README.rst`, Gate-level simulation) |
| `make equiv UNIT=... REF=...` | equivalence of one module with its sources at an earlier commit, both directions, outside CI (`syn/README.rst`, Equivalence with an earlier commit) |

Every top-level test runs the bit-true model in `dv/model` on a case of
`dv/tests/cases`, plays the generated port samples through `esm_top` and
compares every output beat and counter with the model.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Latency, 4096 points, 273 PRBs, 16 layers, last beat after the symbol's last sample | at most 17,700 cycles | 15,252 cycles | `make test TESTS=top_full_4096` |
| Latency spread across REs and symbols | at most 32 cycles | 11 cycles; every live beat 6 cycles before to 5 after `T_s + L_N + 2k`, the offsets that the specification derives from the unit latencies, in the top-level tests held to the window, at 1024, 2048 and 4096 points | `make test TESTS=top_full_4096`; `make test TESTS=^top_` |
| Sink hold-off that loses no live beat | 256 cycles, the specification's skid budget | no beat lost in hold-offs of exactly 256 cycles at the first beat of a PRB, a mid-PRB beat, between bursts and in a backlog packet, at 48 PRBs of 8 layers; in the unit test also behind a backlog packet with 138 live beats queued | `make test TESTS=top_holdoff_phases`, `make test TESTS=det_budget_s4` |
| Factor readiness, 16 layers | at most 2,500 cycles | 1,196 cycles (from the issue of the PRB's last pilot RE) | `make test TESTS=top_full_4096` |
| Detection accuracy, condition number 1,000, 35 dB SNR, worst layer, bit-true model against float64 | at least 40 dB below signal | 64.3 dB | `make test TESTS=model_accuracy_cond1000_35` |
| Detection accuracy, i.i.d. and correlated channels, 10 to 35 dB SNR | at least 40 dB | 74.9 dB or better | `make test TESTS=model_accuracy` |
| Reported SINR against float64, i.i.d., correlated and condition 1,000, 10 to 35 dB, worst layer | within 0.5 dB | 0.0059 dB | `make test TESTS=model_sinr_accuracy` |
| Calibration corrections after the default 8 sweeps against the converged float64 solution, 16 groups, 10 to 35 dB, chains over +-6 dB, reference in group 0 and group 2 | within 0.5 degrees and 0.05 dB | 0.0324 degrees, 0.0042 dB | `make test TESTS=model_cal_accuracy` |
| Float64 sweeps from the start that reach the calibration target, same conditions | at most the default of 8 | 4 with the common-mode correction (217 without) | `make test TESTS=model_cal_sweeps` |
| SINR unit rate, 16 layers | one PRB per 24 cycles | 21.80 cycles per PRB | `make test TESTS=sinr_rate_s4` |
| Clock, 491.52 MHz, slow corner, every unit synthesized alone | no negative slack | met by every unit; of the units changed for closure `esm_sinr` +4 ps, `esm_cal` +1 ps, `esm_regs` +3 ps, `esm_ldl_fram` +38 ps; the other units in their own runs on earlier sources | `make synth UNIT=...` |
| Clock of the whole block, bottom-up (units, then `esm_top` timed by the timing analyzer with the models that its `write_timing_model` writes of each unit) | no negative slack | met in both builds on the current sources. Full build: worst unit `esm_sched` +2 ps in its estimate (`esm_ldl` +3, `esm_det` +9, `esm_sinr` +14), `esm_top` +168 ps in its estimate and +207 ps in the timing analyzer; 9.84 million cells, 1.81 million registers, 11,999 SRAM macros, 5.42 mm2. Base build: `esm_top` +315 ps and +356 ps, 8.15 million cells. The reset pins of the top's own registers are not timed before layout (`syn/README.rst`, Whole block) | `make synth`, `make synth BUILD=base` |
| Line and branch coverage, unit tests under Verilator and `top_one_symbol_vl`, and the test plan's cover points over the top-level tests | at least 90%, every cover point hit | 97.4% of lines, 95.8% of branches, 73 of 73 cover points | `make coverage` |
| Layout of units alone at WC and BC: every net routed, no router DRC violation, no negative setup or hold slack, routed netlist equal to the RTL | all checks pass | all 34 entries of `PNR_UNITS` pass every check in their latest layout, among them `esm_top`'s own logic, `esm_regs`, `esm_fft`, `esm_export`, `esm_ldl_fram`, `esm_chest`, `esm_ingest` and both entries of `esm_det_queue`. `esm_ldl` at four engines passes with its macros in facing columns (setup +5.2 ps at WC, hold +10.0 ps at BC), `esm_regs` with its macros in facing columns (+48.0 ps and +2.0 ps), the SINR engine with +147.5 ps and +14.9 ps, and the SINR array at four engines, at 30% utilization, with +169.4 ps and +16.5 ps. The entries whose RTL changed since their earlier layouts were laid out again on the current sources (`syn/README.rst`, Layout) | `make pnr UNIT=...` |
| Unit netlists in `top_one_symbol`, and started from X | pass, every control output known after reset | the netlists of all 33 units of the gate-level table pass `top_one_symbol` in place of their RTL (`esm_det_stage` with 3 of its 31 netlists, `esm_sinr_group` with 1 of its 5, `esm_det_align` without the checker that names its internals), and 32 leave reset with every control output known (`esm_det_delay` has no control output); `esm_ldl_merge` (combinational) not run; the whole `esm_top` netlist not run, out of memory at 11.5 GB resident within a 14 GB limit before its first cycle | `make gls UNIT=...`, `make gls-block` |

The accuracy figures compare the bit-true model with the float64 reference,
and every top-level test checks that the RTL matches the bit-true model beat
for beat, SINR beat for SINR beat, export memory image and calibration
register read for read. The whole block is synthesized bottom-up; a flat
synthesis does not fit this machine's memory, and no layout or gate-level
run of the whole block has been made. Units are laid out alone with
`make pnr`, and the layouts that were run are listed in `syn/README.rst`.
