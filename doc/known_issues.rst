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
   * - Clock margin of esm_det
     - weakness
     - ``make synth UNIT=esm_det`` meets 2,034 ps with 1 ps of slack, on the
       sum stage of a stage multiplier, after the waiting rows and the RE
       tags moved into RAM delay lines (36 ps before that change). Runs of
       nearly the same text differ by tens of picoseconds, so the margin is
       not firm. Synthesis merges the write counters of the 26 delay lines
       into one set, which then drives every delay-line macro over long
       wires.
   * - Clock of esm_ldl
     - missed target
     - ``make synth UNIT=esm_ldl`` misses 2,034 ps by 65 ps, the best
       figure of the attempts (-80 ps and -148 ps before the normalization
       add was split and the SINR grant registered). The path report shows
       -33 ps on the accumulator of ``esm_ldl_mac``. One engine alone
       (``make synth UNIT=esm_ldl_engine``) meets the clock with 11 ps, so
       the miss is wire length across the 42-engine array and its 991 SRAM
       macros, which needs a floorplan or the engines' small RAMs in
       registers.
   * - Clock of esm_sinr
     - missed target
     - ``make synth UNIT=esm_sinr`` (34 engines) misses 2,034 ps by 242 ps
       on the product stage of an engine's complex multiplier, and the unit
       with four engines (``PARAMS=ENGINES=4,ENGINE_W=2``) by 33 ps, after
       the weighted norm was split (-72 ps before). One engine alone
       (``make synth UNIT=esm_sinr_engine``) meets it with 15 ps, so the
       miss is wire length across the engine array and its 408 SRAM macros,
       as in ``esm_ldl``. The other option units meet the clock alone:
       ``esm_rbmux`` +35 ps, ``esm_ldl_fram`` +6 ps, ``esm_ldl_norm``
       +1 ps, ``esm_cal`` +109 ps, ``esm_export`` +4 ps, ``esm_calacc``
       +1 ps and ``esm_rbslice`` +53 ps.
   * - Clock of esm_slice
     - missed target
     - ``make synth UNIT=esm_slice`` gives -0.4 ps on the estimator's
       smoothing FIR, from a product to its first sum (``prod_s3`` to
       ``sum_s4``), after the FFT delay lines moved to register files
       (+14 ps before). ``esm_chest`` alone meets it (+5 ps). The slice was
       not synthesized again after the estimator's stores moved to register
       files.
   * - SINR grant of the factor RAM
     - weakness
     - The factor RAM sets the SINR grant a cycle ahead for the array of the
       reader's next word, which relies on the SINR unit reading the words
       of a PRB in order. A reader that broke the order would collide with
       detection reads, and only the bound checker would see it. A SINR
       read in the cycle in which an occasion starts can be granted, and
       reads the old occasion.
   * - Whole-block synthesis, layout and hold
     - not run
     - The whole block did not synthesize on this machine:
       ``make synth UNIT=esm_top`` ran out of its 12 GB memory limit after 4
       minutes, with ``KEEP=esm_slice`` after 13 minutes, and runs keeping
       the six largest units, or those and the three option units, were
       stopped unfinished after 26, 15 and 13 minutes, the last two because
       other jobs had left the machine short of memory (see the synthesis
       README). Only units synthesized alone have been timed. No layout,
       hold check, equivalence check or gate-level simulation has been run,
       and ``make pnr`` does not exist yet.
   * - Cover points
     - missed target
     - ``make coverage`` (run in CI after ``make test``) merges the line and
       branch coverage of the 28 tests that run under Verilator, 27 unit
       tests and ``top_one_symbol_vl``, and measured 97.3% of lines and
       95.6% of branches against 90%. The test plan's cover points are not
       counted yet, and no second top-level test runs under Verilator.
   * - Verilator top-level build time
     - weakness
     - Verilator refuses to build ``esm_slice`` as a hierarchical block,
       because every block is verilated with the testbench files, which
       contain delays, and the sixteen slices differ in ``SLICE_INDEX``.
       ``top_one_symbol_vl`` took 12 minutes beside six other tests in
       ``make coverage``, but 25 minutes in a clean CI run beside seven
       simulations, against 24 to 29 minutes before, because the
       verilation step runs on one core. The clean ``bash .ci/run`` took 62
       minutes on 8 cores, against the aim of half an hour.
   * - Size of esm_top.v
     - weakness
     - ``esm_top.v`` is about 1,000 lines of instances, wires and tie-offs
       with no logic of its own, and is not split. Every other RTL file
       holds fewer than 600 lines of code.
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
   * - Calibration with an unpaired reference
     - weakness
     - When no solved row pairs with the reference (for example when the
       reference's slice is read back as failed), the numerator of the
       common-mode factor is zero, so ``alpha`` is 0 and every solved
       correction of the subband is written as 0 after the first sweep. A
       probe of the bit-true model with every pair of the reference's group
       invalid showed this. The specification does not say what a
       solve with a flagged reference must write, and no test covers it.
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
       (30 dB). A saturated correction is flagged in ``CAL_SATURATED0`` or
       ``CAL_SATURATED1`` and counted in ``CNT_CAL_SAT``
       (``top_cal_saturated`` with chains over +-14 dB). Corrections below
       about 1/16 lose the 0.05 dB target to the final rounding.
   * - Calibration run during a solve
     - weakness
     - A run that completes while the previous solve still sweeps waits for
       it, and the calibration symbols that arrive meanwhile are skipped and
       counted in ``CNT_CAL_SKIP`` with ``CAL_STATUS.SKIPPED`` set
       (``top_cal_skip``). Short runs back to back with many sweeps
       therefore still lose symbols, though never without a trace.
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
       cycles (22.97 cycles measured by ``sinr_rate_s4``). Its 148,683
       registers and 977,042 cells (``make synth UNIT=esm_sinr``) exceed
       those of the LDL^H engine.
   * - Export decisions
     - weakness
     - The export document fixes what the specification leaves open: the
       ring pointer, the sequence number and the occasion reference survive
       a datapath reset, ``ENABLE`` is sampled when an occasion completes,
       and an occasion dropped while waiting counts ``min(n, EXPORT_SIZE)``
       aborts. Bursts answered with SLVERR are not repeated.
   * - Random slots
     - weakness
     - Version 2 of the random case generator draws the FFT size and
       cadence per slot with legal transitions, dead ports, ports that stop
       inside a symbol, slots without an occasion and calibration symbols,
       but no 4096-point slot, rejected commit, port skew or early strobe.
       A slot without an occasion keeps the previous slot's PRB table,
       because the specification does not say whether a data RE takes its
       layer mask from its own descriptor bank or from the bank of its
       factor. In random calibration cases the calibration symbols that
       arrive do not follow the run's group order, so only bit-true
       agreement is checked, without a float reference. The model has no
       build setting, so it would predict commit codes 14 and 17 wrongly
       for a base-build case with a masked reference antenna or a bad
       ``D_CAL``. No listed seed has a cadence-4 slot (seed 11 has one and
       passed, but takes about 8 minutes).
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
       check of the first commit compares against that. Entries of the PRB
       table below ``n_PRB`` that were never written are not checked.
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
       (129,839), the SINR unit (148,683) and the matched filter (21,051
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
     - The latency and spread limits are enforced in ``top_full_4096`` only.
       Other top-level tests report them.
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
       backlog. The discard count of that case is covered by the formal
       proof only.
   * - Waived mutants
     - weakness
     - Two of the 30 planted faults are waived with reasons in
       ``dv/mutants/README.rst``, both without a tool proof of equivalence.
