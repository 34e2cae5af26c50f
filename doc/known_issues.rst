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
   * - SINR unit
     - not built
     - The SINR stream is idle in both builds. Its rules are in the
       specification, and the design review cases DR-12 is pending.
   * - Reciprocity calibration
     - not built
     - The estimator accepts calibration symbols and ignores them. The rules
       for the second-review cases SR-4 and SR-5 are in the specification.
   * - Channel export
     - not built
     - The AXI4 master is idle. DR-9 and DR-15 are pending.
   * - Clock of esm_det
     - missed target
     - ``make synth UNIT=esm_det`` misses 2,034 ps by 155 ps at the slow
       corner after two attempts (best figure -60 ps, in an attempt that
       still had an input-to-output path). The worst path is a subtract and
       round in a forward stage, then the multipliers of ``esm_cmul3``.
   * - Clock of esm_ldl
     - missed target
     - ``make synth UNIT=esm_ldl`` misses by 80 ps after two attempts, inside
       ``esm_cmul3`` at 26 x 25 bits (product and final add). The same
       multiplier meets the clock when synthesized alone.
   * - Layout, hold and full-top timing
     - not run
     - Only units synthesized alone have been timed. No layout, hold check,
       equivalence check or gate-level simulation has been run, and
       ``make pnr`` does not exist yet.
   * - Coverage
     - not run
     - The top-level testbench passes Verilator's front end, but its C++
       build of the whole design did not finish within 25 minutes, so no
       line or branch coverage has been measured and ``make coverage`` does
       not exist yet.
   * - Unit reset clears
     - weakness
     - ``reg_dp_clear`` in mid-traffic is covered at the top level
       (``top_soft_reset``) and in the LDL^H unit test, but not in the unit
       tests of the scheduler, FFT, estimator or matched filter.
   * - Ingest body timeout
     - weakness
     - A port that stops in mid-body leaves its symbol open until the next
       marker or a datapath reset. The FFT then gets no abort until then.
   * - Misalignment count
     - weakness
     - Ingest merges misalignment events less than 130 cycles apart into
       one count, so two stray markers close together count once.
   * - CP length for a leading port
     - weakness
     - A port that leads by 64 cycles needs a CP of at least ``64 / c + 1``
       samples per antenna. The specification states it, but no commit
       check enforces it.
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
   * - Early strobe and the register file
     - weakness
     - The register file swaps a committed bank at any strobe, also at an
       early one that the scheduler ignores. The scheduler keeps the bank it
       captured for the running slot, so the slot is not affected.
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
       model's counters are upper bounds.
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
