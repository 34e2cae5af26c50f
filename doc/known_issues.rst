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
     - ``make synth UNIT=esm_det`` now meets 2,034 ps with 36 ps of slack,
       after the subtract of each update was split over two cycles. Four
       runs of nearly the same subtract gave between -155 ps and +6 ps, so
       the margin is not firm.
   * - Clock of esm_ldl
     - missed target
     - ``make synth UNIT=esm_ldl`` misses 2,034 ps by 148 ps after the
       multiplier operands were registered (best figure of the attempts,
       -80 ps, before that change). One engine alone
       (``make synth UNIT=esm_ldl_engine``) meets it with 11 ps, so the miss
       is wire length across the 42-engine array and its 991 SRAM macros,
       which needs a floorplan or the engines' small RAMs in registers.
   * - Clock of the option units
     - missed target
     - Units synthesized alone: ``esm_rbmux`` misses by 26 ps on a path from
       ``rb_valid_all`` to ``rb_pop_all`` that the half-cycle split of the
       unit constraints cannot hold, ``esm_ldl_fram`` by 97 ps on the path
       from the SINR request to its grant, and ``esm_sinr`` with 4 of its 34
       engines by 72 ps in the weighted-norm multiplier. ``esm_ldl_norm``
       shows -56 ps on one path. ``esm_cal`` (+8 ps), ``esm_calacc``
       (+1 ps), ``esm_export`` (+4 ps) and ``esm_rbslice`` (+80 ps) meet it.
       The 34-engine SINR unit has not been synthesized.
   * - Whole-block synthesis, layout and hold
     - not run
     - The whole block did not synthesize on this machine:
       ``make synth UNIT=esm_top`` ran out of its 12 GB memory limit after 4
       minutes, with ``KEEP=esm_slice`` after 13 minutes, and a run keeping
       the six largest units was stopped unfinished after 26 minutes (see
       the synthesis README). Only units synthesized alone have been timed.
       No layout, hold check, equivalence check or gate-level simulation has
       been run, and ``make pnr`` does not exist yet.
   * - Coverage
     - missed target
     - ``make coverage`` merges the Verilator unit tests and
       ``top_one_symbol_vl`` and measures 80.4% of lines (901 of 1,120
       coverage points) and 82.7% of branches (978 of 1,182) against 90%,
       so it fails. It is not run in CI, because it takes about 30 minutes
       and fails its target. Verilator counts blocks of statements rather
       than lines, and ``esm_top``, ``esm_slice`` and ``esm_fft`` have no
       coverage points. The test plan's cover points are not yet counted.
   * - Verilator top-level build time
     - weakness
     - ``top_one_symbol_vl`` took 24 to 29 minutes in the CI runs, because
       the hierarchical mode refuses the testbench package's delays. A clean
       ``bash .ci/run`` took 55 minutes on 8 cores, against an aim of ten.
   * - Modules past 600 lines
     - weakness
     - ``esm_det_solve.v`` is still well past 600 lines of logic.
       ``esm_ldl_engine.v``, ``esm_regs.v``, ``esm_chest.v``,
       ``esm_chest_smooth.v`` and ``esm_cal_pre.v`` were split.
   * - Calibration convergence
     - weakness
     - The sweeps start from ``b = 1`` as specified, and Gauss-Seidel moves
       slowly from there. The bit-true corrections meet the 0.5 degree and
       0.05 dB target against float64 after the same sweeps, but with at
       most 15 sweeps the solution is still far from the true chain ratios
       (``model_cal_accuracy``: float64 is 6.6 degrees and 13.5 dB from the
       true chains after 8 sweeps at 35 dB with 16 groups, and needs about
       200 sweeps to come within 0.2 degrees). Starting each antenna from
       its own pair with the reference antenna would start near the
       solution. It is not built.
   * - Calibration against the true chains
     - weakness
     - Even when converged, subband averaging over a frequency-selective
       coupling leaves about 0.08 dB of magnitude error against the true
       chain ratios (``cal_run``), above 0.05 dB. The requirement's target
       is stated against float64 and is met.
   * - Correction range
     - weakness
     - Corrections are int16 with 13 fraction bits and saturate at 4.0
       (12 dB). Chains spread over +-6 dB on both directions give ratios up
       to 24 dB against the reference, so the generator keeps the reference
       antenna's chains at 0 dB. Corrections below about 0.015 lose the
       0.05 dB target to the final rounding alone.
   * - Calibration run during a solve
     - weakness
     - A run that ends while the previous solve still sweeps waits for it,
       and no new run starts meanwhile, so short runs back to back with many
       sweeps can miss calibration symbols.
   * - Readback FIFO area
     - weakness
     - Each slice keeps its 16-word readback FIFO in flops (about 4,600 per
       slice, 73,000 in the block). A RAM wrapper would save most of them.
   * - SINR unit size
     - weakness
     - The SINR unit runs 34 single-PRB engines to reach one PRB per 24
       cycles (22.97 cycles measured by ``sinr_rate_s4``). One engine meets
       the clock alone, but the whole 34-engine unit has not been
       synthesized, and its area is larger than the LDL^H datapath.
   * - Export decisions
     - weakness
     - The export document fixes what the specification leaves open: the
       ring pointer, the sequence number and the occasion reference survive
       a datapath reset, ``ENABLE`` is sampled when an occasion completes,
       and an occasion dropped while waiting counts ``min(n, EXPORT_SIZE)``
       aborts. Bursts answered with SLVERR are not repeated.
   * - Random slots
     - weakness
     - The random case generator makes 1024-point slots only, without
       calibration symbols, dead ports or port gaps, and every slot has its
       own occasion. No listed seed has a cadence-4 slot (seed 11 has one
       and passed, but takes about 8 minutes).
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
   * - Bank release delay
     - weakness
     - The scheduler releases a retiring descriptor bank 4,096 cycles after
       its last use. The figure covers the LDL^H engine's descriptor reads
       but was chosen, not measured.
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
     - The FFT keeps its later delay lines and the twiddle table in logic
       (about 25,800 registers per slice), the estimator about 55,700
       registers per slice, the LDL^H engine about 114,000 and the
       detection engine about 237,000. No area target is set, but a layout
       will need these reduced.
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
