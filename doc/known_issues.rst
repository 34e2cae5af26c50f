Known issues
============

This list holds every test that is known to fail, every target that is not
met, every feature that is not built yet and every weakness found by a test,
a probe or by reasoning. A test named in the first column as ``NAME`` still
runs in ``make test``, where it is reported as ``KNOWN`` and does not fail the
run.

.. list-table::
   :header-rows: 1
   :widths: 28 16 56

   * - Item
     - Kind
     - Reason
   * - Clock margin of esm_ldl
     - weakness
     - ``make synth UNIT=esm_ldl`` meets 2,034 ps with 25 ps of slack, on the
       read data of the factor RAM, 42 ps between registers and 45 ps in an
       engine. The engine array met it only after every path of an engine
       had over 100 ps alone, at a cost of 43% more registers in the unit
       (185,330 from 129,839) and 8% more area. Runs of nearly the same text differ by
       tens of picoseconds, and the unit is laid out only at four engines
       (see "Layout margin of esm_ldl"). These figures
       come from the sources before the factor RAM registered its read
       ports. On the registered ports the unit step of ``make synth`` meets
       the clock with 3 ps, and the synthesis step of ``make pnr
       UNIT=esm_ldl PARAMS=ENGINES=4,ENGINE_W=2 PNR_CORES=3`` with 11 ps at
       four engines. In the latest runs of ``make synth`` and ``make synth
       BUILD=base`` the unit step of ``esm_det`` meets it with 9 ps (0 ps in
       the run before its live queue was deepened) and that of
       ``esm_sched`` with 2 ps, so these units have little or no margin in
       the estimate either.
   * - Clock margin of esm_sinr
     - weakness
     - ``make synth UNIT=esm_sinr`` meets 2,034 ps with 4 ps of slack, on
       the halves joined with the cross terms in the complex multiplier of
       an engine, and the unit step of ``make synth`` with 8 ps in its
       first run, 11 ps in the run of the whole block and 14 ps in the run
       on the sources with the reset close flag of the SINR group, on the square
       pairs to a square half (the next endpoints have 20 ps or more). Synthesis trades the time that a path does not need for area,
       so these figures are where it stopped and not the limit of the
       pipeline. The clock was met only after the engine was no longer kept
       as a module of its own. While it was kept, two deeper pipelines (the
       parts added in fours, then in pairs) each missed by 17 ps in the unit
       step. Runs of nearly the same text differ
       by tens of picoseconds, and the layout of the 34 engines has not been
       run.
   * - Timing of the whole block
     - weakness
     - The bottom-up synthesis times each unit alone, and OpenSTA times
       the paths between units with the models that its
       ``write_timing_model`` writes of each unit netlist. OpenSTA times
       under ideal clocks with the pin loads of the cells and no wires, so
       its slacks are larger than the synthesis estimate would give. No
       timing of the whole netlist with wires, layout, clock tree, hold
       check at the fast corner, reset recovery check, equivalence check or
       gate-level simulation of the whole block has been run. A flat
       synthesis (``make synth UNIT=esm_top``) runs out of memory on this
       machine (see the synthesis README).
   * - Word order of the SINR reader
     - weakness
     - The factor RAM sets ``ldl_sinr_rd_ready`` a cycle ahead for the array
       that the reader's next word reads in the cycle after its grant. The
       proof ``sinr_order`` (``make formal PROOFS=sinr_order``) shows that
       the SINR unit keeps that order for every input sequence, and its
       bound checker asserts it in every simulation, but the factor RAM does
       not check a request against the array it expected. No word is
       returned for a read whose bank's occasion starts in the cycle of its
       grant or in the next cycle, so a reader must count such a grant
       without a word, as the SINR unit does.
   * - Layout, equivalence and gate-level runs
     - weakness
     - The block has no layout of its own. ``make pnr`` lays it out unit by
       unit, and all 34 entries of ``PNR_UNITS`` pass every check in their
       latest layout, on the current sources for every entry whose RTL
       changed since its earlier layout (see the synthesis README, Layout
       results),
       ``esm_top``'s own logic, both arrays at four engines and both
       entries of ``esm_det_queue`` among them. The whole-block netlist of
       ``esm_top`` has had no gate-level run (see "Gate-level run of the
       whole netlist"). ``make gls`` synthesizes a netlist for each
       parameter set of a unit and places it at the instances of that set.
       The netlists of 33 units pass ``top_one_symbol`` in place of their
       RTL: ``esm_regs``, ``esm_sched``, ``esm_ingest``, ``esm_fft``,
       ``esm_mf``, ``esm_calacc``, ``esm_rbslice``, ``esm_comb``,
       ``esm_ldl_norm``, ``esm_ldl_fram``, ``esm_det_factor``,
       ``esm_det_align``, ``esm_det_stage``, ``esm_det_delay``,
       ``esm_det_output``, ``esm_det_queue``, ``esm_det_regfifo``,
       ``esm_sinr_engine``, ``esm_sinr_group``, ``esm_sinr_out``,
       ``esm_sinr_log``, ``esm_cal_run``, ``esm_cal_cor``, ``esm_rbmux``,
       ``esm_export``, ``esm_demap``, ``esm_chest``, ``esm_slice_bank``,
       ``esm_ldl_engine``, ``esm_ldl_recip``, ``esm_cal_sweep``,
       ``esm_cal_solve`` and ``esm_cal_pre``. ``esm_ldl_merge`` is
       combinational and has no gate-level run. ``esm_det_stage`` passed
       with three of its 31 netlists in place, one of each mode, because all
       31 at once were stopped by the time limit at cycle 34,000.
       ``esm_sinr_group`` passed with the netlist of ``g_group[1]`` alone
       (753 cycles/s). All five of its netlists at once reached cycle 31,000
       of 67,441 and were then stopped by the kernel for lack of memory
       (8.1 GB resident) while a synthesis ran beside them. Every unit's
       netlists leave reset from X with every control output known, but for
       ``esm_det_delay``, which has no control output. The read-back ok
       flags of ``esm_rbmux`` and ``esm_rbslice`` and the close flag of the
       SINR group result were unknown after reset until they were given a
       reset.
   * - Gate-level run of the whole netlist
     - not run
     - ``make gls-block`` could not simulate the full-build netlist of
       ``esm_top`` (9.65 million cells). Within the 14 GB address-space
       limit the simulator ran out of memory before the first cycle, at
       11.5 GB resident, both for the start from X and for
       ``top_one_symbol``. Elaboration alone took 6.9 GB. No cycle was simulated, so the rate of
       the whole netlist and whether it finishes ``top_one_symbol`` in two
       hours are not known, and its control outputs after reset have not
       been checked (see the synthesis README, Whole-block netlist).
   * - Router violations at macro edges
     - weakness
     - The router leaves violations at the pin edge of a
       ``fakeregfile_128x64`` macro where the edge lies off the M5 track
       phase, where the macro placer packs such macros with their pin
       edges 2 um to 3 um apart and no rows of cells between them, or where
       many nets cross the macros (see the synthesis README, Router
       violations at macro pins). The layout moves every placed macro onto
       the track phase, and five units have settings of their own.
       ``esm_det_queue``, ``esm_ldl`` and ``esm_regs`` place their macros in
       facing columns with rows of cells in the channels, and their entries
       pass every check (``make pnr UNIT=esm_det_queue
       PARAMS=DEPTH=160,WIDTH=569,COUNT_W=8 PNR_CORES=2``, the same with
       ``DEPTH=145``, ``make pnr UNIT=esm_regs PNR_CORES=4``, and see
       "Layout margin of esm_ldl"). ``esm_regs`` keeps 2.0 ps of hold at BC.
       Its layout with the macro placer stopped in global routing on the
       release sources, where an earlier one had passed, so these margins
       move with small changes of the RTL. The SINR array
       at four engines is laid out at 30% utilization
       (``syn/layout/units.mk``), because at 40% it left 5 violations at the
       pin edges of two engines' ``fakeregfile_128x64`` macros. ``esm_chest`` keeps the macro placer with a halo of
       4 um at the sides of the macros, where the pins lie, and passes
       every check (``make pnr UNIT=esm_chest PNR_CORES=3``) with 9.9 ps of
       setup at WC and 0.6 ps of hold at BC left, where the 2 um halo had
       left 38.9 ps and 7.5 ps with 2 violations. Every other unit keeps the
       2 um halo and 40% utilization. A
       unit whose macro count or placement changes can meet the same
       violations again and then needs settings of its own.
   * - Gate-level run of esm_det_align
     - weakness
     - ``make gls UNIT=esm_det_align`` passes ``top_one_symbol`` without
       ``esm_mask_chk``. That checker, which is bound to ``esm_top``, names
       ``pair_valid``, ``slot_usable`` and ``lookup_mask`` inside
       ``esm_det_align``, which the netlist does not keep and no port of
       the unit carries, so the target leaves its bind out of that run. The
       layer masks are not compared while the netlist is in place.
   * - Start from X of esm_det_delay
     - not run
     - ``esm_det_delay`` has no control output, only its delayed data,
       which its RAM leaves unknown until the first pass. ``make gls
       UNIT=esm_det_delay`` reports its 25 netlists as not checked from X
       and runs the top-level case.
   * - Port clock of the unit layouts
     - weakness
     - The layout checks time each corner with the port clock at that
       corner's own tree latency, from the soonest to the latest arrival of
       ``clk`` at the clock pins of that corner (see the synthesis README,
       Checks). The flow's own timing repair still sees one port clock
       latency for both corners, from the earliest arrival at BC to the
       latest at WC, so it repairs port paths against a wider clock than
       the checks use and spends hold buffers that they do not need. In
       the third layout of ``esm_regs``, which passes every check, the hold
       repair stopped at its buffer limit after 19,629 buffers at the clock
       tree step and 23,647 after global routing. The latest arrival
       includes the clock pins of the RAM macros, which can sit at the end
       of the tree (80 ps after the soonest register of ``esm_ldl_fram`` at
       WC), and inputs are launched at it. The second layout of
       ``esm_ldl_fram`` missed setup at WC by 21.2 ps from the input
       ``sinr_fac_rd_idx``, launched there, to the chip enable of a RAM
       macro, and the third, whose macros were moved onto routing tracks,
       passed every check with 15.4 ps on its worst path, so that margin
       depends on placement. The factor RAM now registers its read
       requests, and its fourth layout passes every check with 125.1 ps on
       its worst setup path at WC (``make pnr UNIT=esm_ldl_fram
       PNR_CORES=3``). Rows of
       "Layout results" above the second ``esm_sched`` row were checked
       with the single latency and keep their figures.
   * - Layout margin of esm_ldl
     - weakness
     - ``make pnr UNIT=esm_ldl PARAMS=ENGINES=4,ENGINE_W=2 PNR_CORES=3``
       passes every check with the unit's 155 macros in facing columns, one
       set of columns per macro master with channels sized from the pin
       count of the facing edges (see "Router violations at macro pins" in
       the synthesis README). The margins are thin: 5.2 ps of setup at WC,
       on the path from the input ``cmb_gram_part`` to a diagonal register
       of the normalizer, which carries about 600 ps of hold buffers that
       the flow's repair added against the port clock of both corners, and
       10.0 ps of hold at BC. Two earlier layouts on these sources did not
       route (5,235 violations at the factor RAM's macro pins in the second),
       and one on the earlier factor RAM missed setup at WC by 148.5 ps.
       The share of vertical tracks behind the channel width (half of them)
       is a judgement, and only the channels that the 700 um die leaves
       (39.4 um for the factor RAM, 32.6 um at least) were laid out. The
       die is sized from the cell area, not from the columns, so a larger
       unit can stop at macro placement with the width it needs. The
       detection solver's 31 stages follow from ``NUM_LAYERS`` and cannot
       be reduced by a parameter, so one stage is laid out alone.
   * - Cover points
     - weakness
     - ``make coverage`` (run in CI after ``make test``) merges the line and
       branch coverage of the 29 tests that run under Verilator, 28 unit
       tests and ``top_one_symbol_vl``, and measured 97.4% of lines and
       95.8% of branches against 90% in the CI runs of ``260aafa`` and
       ``b64a4db``, and it counted every one of the test plan's 73 cover
       points over the passing top-level and unit tests with a cover file. No second
       top-level test runs under Verilator. ``tag_error`` is hit by
       ``top_tag_error``, which forces the tag of a slice whose antennas are
       all masked, and by ``top_tag_error_live``, which forces it on eight
       REs of a live symbol on a slice that carries data and takes their
       layers and ``TAG_ERR`` from the model. Both run in the simulator only.
       The model places a tag fault on live symbols of the first slot only,
       so a tag error on a backlog RE or on a Gram word of a live slice is
       not run at the top level.
   * - Simulator stall in CI
     - weakness
     - In one clean CI run on eight cores, ``top_soft_reset_export`` printed
       its slot strobe for slot 7 in cycle 63,485 and then nothing for 25
       minutes at full CPU, where alone it passes in about 30 s. The cause
       was not found: 79 runs of the test, alone, eight at a time on three
       cores, under extra load and with the shared compiled image cold,
       warm or mismatched, all passed with identical logs, and the
       testbench has no loop without a time step. The simulator starts a
       thread per core for every job, writes the image and its link file
       without a lock between them, and can restart a run after an
       internal fault, and any of these may be involved. ``make test`` now
       bounds such a stall: ``tb_top`` prints its cycle count every 20,000
       cycles, and the runner stops a simulation whose count stays for
       300 s, runs it once more without the shared image and fails it if it
       stalls again (see the test plan, Run time in CI). A stall before the
       first count, or in a unit test, which prints no count, still waits
       for the 3,600 s time-out.
   * - SINR stream in the gate-level runs
     - weakness
     - ``make gls`` runs ``top_one_symbol``, which does not compare the SINR
       stream, and passes no option to the testbench. The SINR results of a
       SINR netlist were compared with the model only in a run by hand of
       the ``g_group[0]`` netlist of ``esm_sinr_group`` on the case of
       ``top_sinr_one_symbol`` (all 4 beats equal), on the sources before
       the group's close flag was given a reset.
   * - Verilator top-level build time
     - weakness
     - The top testbench builds ``esm_slice`` as one hierarchical block,
       which halves the generated C++ (89 MB against 188 MB). From an empty
       folder, with three jobs on six cores at a low load, the build of
       ``top_one_symbol_vl`` took 117 s against 205 s for the flat build,
       and the run 69 s against 84 s (``make vsim`` on the command of the
       test). ``VSIM_COVERAGE=1 make test TESTS=top_one_symbol_vl`` on two
       cores shared with other jobs took 904 s, of which 834 s were the
       build (591 s for the compile of the top) and 69 s the run. The
       verilation of the top still runs on one core (25 s at a low load,
       about 200 s in the loaded runs). In the clean CI run on eight cores,
       ``top_one_symbol_vl`` took 418 s beside seven other jobs, and it is
       still the longest job of ``bash .ci/run``. The block build relies on
       ``dv/verilator/hier_verilator.sh``, which works around three limits
       of Verilator 5.052. It verilates the block without the testbench
       files, whose delays a block build refuses. It keeps the block's model
       alive after its final process, because the coverage file is written
       later and the run crashed without it. It touches the top's makefile
       before the top is verilated, because a rebuild after the sources had
       been touched but not changed called the launcher again without end.
   * - Size of esm_top.v
     - weakness
     - ``esm_top.v`` is about 1,000 lines of instances, wires and tie-offs
       with no logic of its own, and is not split. Every other RTL file
       holds fewer than 600 lines of code.
   * - Shift clamp of the common-mode factor
     - weakness
     - ``cal_common_mode_s8`` reaches the clamp of the shift of ``alpha``
       at 75 only with a shift of 77, and a shift above 75 gives ``alpha``
       of 0 with or without the clamp, so the test shows the value that the
       clamp leaves and not the clamp itself. A copy of the unit with the
       clamp moved to 60 failed the test, as did copies with ``alpha`` of 0
       for a zero denominator, without the saturation of ``alpha`` and
       without the saturation of ``v_i`` in the common-mode pass (one-line
       faults applied as a probe, not rows of the fault table). The lower
       clamp at -25 cannot be reached, because the sums of the common-mode
       pass keep the shift at -23 or more. The four ``cal_`` cover points
       of these branches are counted by the bit-true model on the test's
       stimulus and not in the unit.
   * - Calibration against the true chains
     - weakness
     - The converged float64 solution itself is 0.17 degrees and 0.098 dB
       from the true chain ratios at 35 dB, which is the residual of
       subband averaging over a frequency-selective coupling, and 1.7 to
       4.0 degrees and 1.1 to 2.1 dB at 10 dB (``model_cal_accuracy``,
       reported and not checked). At low SNR the noise in the denominators
       biases the least-squares magnitudes. The common-mode correction
       takes the corrections onto that biased solution within a few sweeps,
       so at 10 dB with reference 2 they are now 2.09 dB from the true
       chains in magnitude, where the plain sweeps left them 0.90 dB away.
       The requirement's target is stated against float64.
   * - Calibration with a silent reference
     - weakness
     - A solve whose reference is silent in a subband (its pairs valid, but
       every ``Q_iR`` of the phase-1 antennas zero) fails with
       ``CAL_STATUS.SILENT_REF`` and keeps the corrections
       (``cal_silent_ref_s14``, ``top_cal_silent_ref``). The check asks for
       exact zeros, so a reference that is nearly silent, whose ``Q_iR``
       are a few LSBs, passes it, and its solve completes with starts and
       corrections that rest on those few LSBs. No report marks such a
       solve. The stimulus of the zero common-mode denominator in
       ``cal_common_mode_s8`` is of this kind: the start of one antenna
       saturates.
   * - Calibration review findings
     - weakness
     - The fixes of the design review's CR-6 to CR-14 are built, but CR-11
       only as a report: a flagged antenna still keeps a correction solved
       against an older reference when the reference changes, and
       ``CAL_STALE0`` and ``CAL_STALE1`` name it. The readback guard of CR-9
       is reached only by ``cal_guard_s13``, whose calibration symbols are
       3,316 cycles apart. At the shortest real symbol (4,356 cycles) a run
       that keeps the previous run's spacing does not reach it (see the
       calibration unit's document, Solve schedule).
   * - Calibration symbol position
     - weakness
     - A write of ``CAL_CTRL`` that changes ``ENABLE`` or ``GROUPS`` clears
       the calibration symbol position and abandons a run that has begun,
       also when a second write sets the field back before the next
       symbol, so a run can be stopped but not paused. Back-to-back runs
       lose the whole next group cycle when the last group's readback or
       the solve's start comes after the next calibration symbol's first
       RE. No test measures how close runs at real symbol spacing come to
       that. ``top_cal_rewrite`` changes the fields in the middle of two
       runs, once between symbols and once with a symbol in flight, and
       compares the abandon with the model. ``top_cal_ack`` and
       ``top_cal_position`` write ``CAL_CTRL`` with unchanged fields and
       ``CAL_EVENTS`` in the middle of a run, which goes on. A write of
       ``CAL_EVENTS`` in the cycle of a calibration solution or of a skip
       is reached only by the register file tests ``regs_cal_full`` and
       ``regs_cal_base``, against the testbench's own model of the two
       registers, and not at the top level, because the bit-true model
       places host writes only to within 48 cycles.
   * - Calibration broadcast at an abandon
     - weakness
     - A write of ``CAL_CTRL`` that abandons a run clears the calibration
       broadcast's active flag at once, also while a symbol is in flight
       (specification, Calibration). ``top_cal_rewrite`` makes such a write
       (``ENABLE`` cleared) in mid-symbol and the run checker ``esm_cal_run_chk`` allows only
       this change within a symbol. No test shows that the rest of that
       symbol is not accumulated, because an abandoned run is never solved.
   * - Common-mode factor with an unconnected island
     - weakness
     - Rows that reach the reference through no chain of valid pairs still
       enter the denominator of the common-mode factor, which slows the
       correction of the connected rows. A float64 probe at 10 dB with
       groups 3 and 4 paired only with each other came within 0.015
       degrees and 0.031 dB of the converged solution after 8 corrected
       sweeps, where the float64 sweeps of ``model_cal_accuracy``, which has
       no island, come within 0.0015 dB. That is inside the target but with
       less margin, and no test covers it.
   * - Correction range
     - weakness
     - Corrections are int20 with 14 fraction bits and saturate at 32
       (30 dB), which holds the ratios of chains over +-6 dB each on both
       directions (up to about 24 dB). A saturated correction sets its
       antenna's bit in ``CAL_SATURATED0`` or ``CAL_SATURATED1`` and counts
       in ``CNT_CAL_SAT`` (``cal_saturate_s7`` and ``top_cal_saturated``). The rounding step of
       ``2^-14`` keeps the 0.05 dB target down to magnitudes of about 1/16
       (24 dB below the reference) and loses it below about 1/128.
   * - Calibration run during a solve
     - weakness
     - A run that completes while the previous solve still sweeps waits for
       it, and the calibration symbols that arrive meanwhile, and then every
       one up to the next position 0, are skipped and counted in
       ``CNT_CAL_SKIP`` with ``CAL_STATUS.SKIPPED`` set
       (``cal_back_to_back_s5``, ``cal_position_s11``, ``top_cal_skip`` and
       ``top_cal_position``). Short runs back to back with many sweeps
       therefore still lose symbols, up to a whole group cycle after the
       waiting solve starts, though never without a trace.
   * - Arming position in the calibration unit test
     - weakness
     - The unit testbench does not know when a waiting solve starts. It
       takes the ``CAL_DONE`` of the solve before it as that start and
       expects the run to arm at the first position 0 after it, so a start
       that came late by a whole symbol would not be noticed.
       ``cal_position_s11`` checks that this ``CAL_DONE`` falls inside a
       group cycle, so that the skips up to position 0 are exercised.
   * - Datapath reset before a solve's end
     - weakness
     - ``cal_control_s12`` gives the datapath reset 256 cycles before the
       ``CAL_DONE`` that the schedule of the unit document predicts, so that
       the saturated corrections of the last subband are already written.
       The ports do not show when a correction is written, so a change of
       the schedule could move the reset before those writes without the
       test noticing. On the RTL from before the saturation count moved to
       ``CAL_DONE``, the test counted the 7 saturated corrections of the
       abandoned solve (16 events against 9), so the reset did come after
       them there.
   * - Field copies of the solve
     - weakness
     - ``cal_fields_s10`` and ``top_cal_fields``, in which the next run's
       symbols bring another reference, mask, sweeps, ``S`` and ``SB_PRBS``
       while a solve runs, passed on the RTL from before the field copies
       were specified as well as on the RTL with them, so no test has been
       seen to fail on a solve that takes a later descriptor's fields.
   * - Solve timing in the model
     - weakness
     - The model knows the length of a solve only to a tenth, because the
       solve schedule of the calibration unit's document gives its cycles
       as approximate. The 620 cycles per subband and sweep that the
       common-mode correction adds are the document's estimate and were not
       measured in the model's own tests. The model stops with an error
       when an export start, a run's completion or a calibration symbol
       falls inside that window, so a case near a boundary cannot be
       modelled.
   * - SINR unit size
     - weakness
     - The SINR unit runs 34 single-PRB engines to reach one PRB per 24
       cycles (21.80 cycles measured by ``sinr_rate_s4``). Its 243,796
       registers and 1,251,089 cells (``make synth UNIT=esm_sinr``) exceed
       those of the LDL^H engine. The 4-bit parts of the weighted norm, with
       their operand copies, added about 76,000 registers to the 167,976 of
       the engine before them, and the group registers of the engine array
       and the four-stage multipliers added 19,293 to the 148,683 before
       that. The L RAM of each engine stays in eleven register-file macros
       of 32 x 46 bits, of which 12 rows are used, because each factor word
       writes ten entries at once.
   * - Export decisions
     - weakness
     - The export document fixes what the specification leaves open: the
       ring pointer, the sequence number and the occasion reference survive
       a datapath reset, ``ENABLE`` is sampled when an occasion completes,
       and an occasion dropped while waiting counts ``min(n, EXPORT_SIZE)``
       aborts. Bursts answered with SLVERR are not repeated.
   * - Random slots
     - weakness
     - Version 3 of the random case generator adds refused commits in
       mid-sequence, cadence-4 and 4096-point slots, port skew inside and
       just past the window, early strobes, datapath resets, the SINR stream
       and the export, and random backpressure on the layer, SINR and memory
       ports. Its 4096-point slots carry at most 36 PRBs and come last in
       their case, because the full band takes too long in the simulator.
       Under the random backpressure SINR drops and export aborts are
       checked by rule, not bit for bit, and after a datapath reset the
       counters are upper bounds. The random cases run without the float
       reference. In random calibration cases the calibration symbols that
       arrive do not follow the run's group order, so only bit-true agreement
       is checked. Version 3 draws no calibration runs. The case of
       ``top_random_v2_cal_s51`` ends with ``CAL_DONE`` at 0, so it checks
       the calibration symbols, accumulation and register reads of a run
       but reaches no solve. The solves are checked by the directed
       calibration tests.
   * - Backlog credits and the layer mask
     - weakness
     - The detection engine takes the layer mask of a data RE from its
       factor, but the scheduler counts the credits of a backlog PRB from
       the PRB table entry of the data symbol's own descriptor bank. Commit
       code 19 makes the two equal in every accepted sequence, and the
       checker ``esm_mask_chk`` asserts it for every data RE that has a
       factor. If they differed, a PRB whose factor mask is empty would hold
       its 12 credits for good, and a PRB whose own entry is empty would
       return credits that it never took.
   * - Ingest deadline
     - weakness
     - Ingest closes a symbol at ``T_s + 64``, which assumes exactly one
       sample every ``c`` cycles. A port whose samples drift more than 64
       cycles late is cut where it used to be accepted.
   * - Misalignment count
     - weakness
     - Ingest merges misalignment events less than 130 cycles apart into
       one count, so two stray markers close together count once.
   * - RE buffer region conflict
     - weakness
     - A backlog read and a pre-pilot write of the same region in one cycle
       return wrong data. The scheduler never issues them together, and only
       the demapper's checker would see it.
   * - Bank release checks
     - weakness
     - A retiring descriptor bank is released when every reader's busy bits
       for it are low. The busy spans of the slices (68 cycles after a
       symbol window, 166 after a pilot RE) are fixed pipeline latencies,
       checked by assertions against the demapper and estimator outputs but
       not derived from their state. The assertion that the export requests
       no PRB that the rewrite of its H bank has passed saw no case in the
       tests that were run, and no assertion ties the export's abort count
       to the overtaken PRBs.
   * - Descriptor after a hard reset
     - weakness
     - After a hard reset the active bank holds zeros, and the transition
       check of the first commit compares against that. A PRB table entry
       never written since the hard reset reads as zero in the datapath and
       in the PRB table check, so it is checked like a written zero. Pilot
       entries that were never written still hold whatever the RAM held, and
       no commit check looks at them.
   * - Slot strobe before the first commit
     - weakness
     - A slot strobe after the hard reset and before the first commit starts
       a timeline from the active bank's zeros, cadence 0 included. The
       specification does not say what that timeline does, and no test
       plays such a strobe.
   * - NPRB above 273
     - weakness
     - The interface forbids an NPRB above 273, but commit code 5 checks
       only ``12 NPRB <= N``, so a descriptor with NPRB 274 to 341 is
       accepted at 4096 points, while the PRB table, H RAM and factor RAM
       hold 273 PRBs.
   * - ENABLE cleared as a run ends
     - weakness
     - A ``CAL_CTRL`` write that clears ENABLE in the very cycle in which
       the last symbol of a run ends abandons the run, so it never
       completes and BUSY never rises. From the next cycle on, as the
       specification states, only a datapath reset stops a completed run.
       No test writes ``CAL_CTRL`` in that cycle.
   * - Skid budget tests
     - weakness
     - The live queue holds 144 beats for a worst case of 139, a hold-off
       of 256 cycles that begins inside a backlog packet with live beats
       already queued behind it, which needs an earlier short hold-off. Only
       the detection unit test ``det_budget_s4`` builds that case (138 live
       beats in the queue at its peak). At the top level
       ``top_holdoff_phases`` reaches about 132, and its backlog hold-off
       about 96, because without an earlier hold-off the last backlog
       packet leaves well before the next live burst. Its backlog trigger
       was chosen from a run of the design, because the model's backlog
       schedule does not follow the credits, so a change of the backlog
       pacing makes the test fail rather than pass without the case.
   * - BUSY across a completed solve
     - weakness
     - ``top_cal_busy`` polls ``CAL_STATUS`` back to back through two runs of
       one group, whose solves fail with ``NO_ANCHOR``, because one group
       gives no pair that is valid in both directions. BUSY across the
       sweeps and the correction write of a completed solve is not polled.
       The checker ``esm_cal_chk`` asserts in every calibration test that
       the readback wait hands over to the pending solve in one edge and
       that BUSY falls only after the solve has started.
   * - Estimator input rate
     - weakness
     - Smoothing reads the raw estimates of PRB P+3 one cycle after they are
       written, which holds only at the full rate of one pilot RE every two
       cycles. The scheduler issues at that rate, but nothing in the
       estimator detects a slower stream.
   * - Noise estimate
     - weakness
     - The per-PRB noise is biased low by the weight of the smoothing centre
       tap, and the overlapping comb-4 pairs are not independent. The float
       reference runs the same estimator.
   * - Area
     - weakness
     - Storage moved to RAM wrappers lowered the registers per slice of the
       FFT from 26,805 to 14,150, of the estimator from 56,026 to 26,503 and
       of the readback FIFO from 4,589 to 622, and those of the detection
       engine from 270,477 to 202,917 (``make synth UNIT=...`` of each
       unit, before and after, in the unit documents). The LDL^H engine
       (185,330, up from 129,839 when its engines were pipelined for the
       clock), the SINR unit (148,683) and the matched filter (21,051
       per slice) were not reduced. The matched filter's H buffers, the
       estimator's pilot buffers and the detection engine's small
       coefficient RAMs stay in registers, because macros of the widths
       they need would be larger. The estimator's two register-file stores
       are declared 32 words deep, of which 16 are used, because the RAM
       wrapper keeps arrays of up to 4,096 bits in flops by default. No
       area target is set.
   * - LDL^H structure
     - weakness
     - The plan called for one MAC array interleaving at least 18 PRBs. The
       engine instead runs 42 single-PRB engines of one multiplier each on a
       24-cycle grid. Throughput and latency meet the plan, at a higher
       register count.
   * - Numeric widths left in the LDL^H, SINR, register and export units
     - weakness
     - The ports, registers, fields, counts, exponent limits and product
       widths of these units take their widths from the include files or
       from local parameters derived from them. A few numbers stay. The seed
       table ``esm_recip_seed_rom`` is generated and keeps numeric port
       widths, which ``RECIP_SEED_INDEX_W``, ``RECIP_SEED_W`` and
       ``RECIP_COUNT_RECIP_W`` in ``esm_factor.vh`` repeat. The entry index
       tables and reciprocal request slots of ``esm_ldl_engine`` and
       ``esm_sinr_engine`` are constant tables of unsized values, whose
       widths come from the function types. State codes (``esm_export_req``,
       ``esm_regs_tables``), cadence codes (``esm_regs_check``) and AXI codes
       (``BURST_INCR``, ``CACHE_BUFFERABLE``, ``RESP_OKAY``) keep their
       encodings as sized values of named widths. The pointer pipelines of
       ``esm_sinr`` (``view_ptr_q``, ``q_ptr_q``) have numeric depths, not
       widths. The bank busy wires of ``esm_top``, ``esm_cal`` and
       ``esm_slice`` are outside this change and still have two-bit widths.
   * - Detection multipliers
     - weakness
     - 136 complex multipliers against the plan's 120, because stages with
       an odd row count leave one multiplier idle in one half.
   * - Backpressure in the model
     - weakness
     - The bit-true model has no backpressure. Under a hold-off past the
       budget the scoreboard accepts any cut of the rest of a symbol that
       ends with the right null beat and counter, and in the reset tests the
       model's counters are upper bounds. The same holds for the options:
       SINR drops, export aborts under memory backpressure and write errors
       are checked by rule (a proper prefix, the closing null beat, counters
       equal to the events seen), not bit for bit.
   * - Latency limits
     - weakness
     - Every top-level test without backpressure on the layer stream or
       ``+allow_drops`` holds each live beat to the window of the
       specification's live latency, ``T_s + L_N + 2k`` from -16 to +15
       cycles, with ``L_N`` from the specification's table. A reset test
       holds the beats before the reset and those of the slots kept after
       it. ``make test`` over the 85 top-level tests other than
       ``top_one_symbol_vl`` that existed before ``top_holdoff_phases`` and
       ``top_cal_busy`` held 55 of them to the window, every held beat
       6 cycles before to 5 after its due cycle at 1024, 2048 and 4096
       points, the offsets that the specification derives for RE 11 and
       RE 0 of a PRB. Twenty-two tests draw layer backpressure and only
       report (the random cases up to 12 cycles late, the hold-off tests up
       to 66,865 cycles), and eight calibration tests have no live symbol. Every other
       case of the random slot generator draws layer backpressure, so only
       ``top_random_v3_4096_s9_ready`` holds random masks and allocations
       to the window, with one seed. ``top_one_symbol_vl`` was not run with
       the window. The absolute limit of 17,700 cycles and the spread limit
       of 32 stay plusargs of ``top_full_4096``, and the spread that
       ``+spread_limit`` checks (latency less ``2k``) mixes the readout
       offsets of different FFT sizes in a case of several sizes (6,155
       cycles in ``top_random_v3_4096_s9_ready``), so it is only meaningful
       for a case of one size. ``top_holdoff_phases`` holds a backlog
       packet with live beats behind it, which the specification allows,
       but like every test with layer backpressure it only reports the
       latency.
   * - Scheduler proof in parts
     - weakness
     - The proof that the pre-pilot buffer releases each element once is
       split over the backlog, issue and launch modules, each proved with
       the others replaced by their stated guarantees, at up to 16 PRBs per
       region. A harness of all three together did not close in 40 minutes,
       the timeline itself is not proved, and release is proved safe but not
       live.
   * - Register file proof abstractions
     - weakness
     - The bank proof treats the commit checks and the table RAM data as
       free values, so it says nothing about the checks themselves.
   * - Region refill while backlog is pending
     - weakness
     - The scheduler's unit tests never refill a region that still holds
       backlog. At the top level ``top_backlog_discard`` does it under a
       sink hold-off, checked by rule, and ``top_backlog_refill`` without
       backpressure, where the discard count and every PRB that leaves come
       from the model. The model's backlog schedule has no credit counter,
       so it is exact only while the PRBs with layers in flight hold fewer
       than 160 credits. A backlog PRB returns its 12 credits about 300
       cycles after its launch, so a drain of more than 13 such PRBs back to
       back waits for credits in the design and not in the model.
       ``backlog_refill`` therefore gives layers to only ten of its 85 PRBs.
       A refill that cuts a long drain of full PRBs has no exact prediction.
   * - Waived mutants
     - weakness
     - Two of the 30 planted faults are waived with reasons in
       ``dv/mutants/README.rst``, both without a tool proof of equivalence.
