Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. Each finding below is a failing case worked
through the plan. The plan was fixed for every one of them, and the
specification carries the fix. A covering test marked pending does not exist
yet. The test plan lists every test by name.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - DR-1
     - A 4096-point slot followed by a 1024-point slot at cadence 1. The new
       symbol 0 reaches the FFT paths about 5,800 cycles before the old
       symbol 13 has drained and overwrites the reorder RAM during its
       readout. Each descriptor passes its own check.
     - serious
     - A commit is also checked against the descriptor it will follow.
     - ``regs_full_s1`` and ``regs_full_s2`` (every commit check),
       ``top_slot_4096c1_1024c4``, ``top_slot_1024c4_4096c1``,
       ``top_slot_1024c2_edge`` (tightest legal), ``top_slot_1024c1_rejected``
       and ``top_slot_1024c2_rejected``
   * - DR-2
     - Port 5 dies after the occasion. Its Gram share stays in the factor
       while its matched-filter share is zero, about -17 dB error on every
       layer with no flag. A missed first pilot symbol mixes layers.
     - serious
     - Zero H and noise share for a slice that misses any pilot symbol,
       noise normalized by valid antennas, incomplete flag and counter for a
       missed data symbol.
     - ``top_dead_port``, ``top_drop_data_symbol``, ``top_masked_antenna``
   * - DR-3
     - Backlog fills a shared output queue during a hold-off that ends just
       into a live window, so the live symbol is dropped while backlog
       survives. 128 credits also cap the drain rate.
     - serious
     - Separate live queue, sized for the 256-cycle skid budget (144
       beats), and credit-based backlog queue (160 beats), arbiter at packet
       boundaries, live first.
     - ``top_holdoff_backlog``, ``top_holdoff_drop``, ``top_holdoff_budget``,
       ``top_holdoff_phases``, ``det_budget_s4``
   * - DR-4
     - Software rewrites a committed shadow after a passing commit, and an
       unchecked descriptor becomes active at the strobe.
     - serious
     - Writes to committed, active or retiring banks get SLVERR, an
       uncommit command, the swap wins over a same-cycle write.
     - ``regs_full_s1`` (writes after commit, uncommit, the same-cycle case),
       bank checker in every simulation, formal bank proof
   * - DR-5
     - A soft reset while the sink holds TREADY low drops TVALID without a
       handshake, leaves a packet open and never releases the retiring bank.
     - serious
     - Soft reset as request and done, pending beats completed, packets
       closed by a null beat, export bursts completed, retiring bank
       released.
     - ``regs_full_s1`` (reset sequence), ``top_soft_reset``,
       ``top_hard_reset``
   * - DR-6
     - Pre-pilot data with a two-symbol occasion. Backlog issue starts while
       the last Grams still need the matched filter.
     - serious
     - Backlog only outside live, last-pilot and calibration windows, with a
       guard after each pilot window. A bound checker asserts single claims.
     - ``sched_backlog``, ``top_pre_pilot3``, ``top_holdoff_backlog``, the
       scheduler's single-claim checker in every simulation
   * - DR-7
     - Correlation 0.998 (condition number about 1,000) at 35 dB SNR. 16-bit
       Gram, matched-filter and L words miss the 40 dB target.
     - serious
     - At least 24-bit mantissas from the matched filter to the detection
       datapath, three-stage multipliers, PRB peak output exponent.
     - ``ldl_band_s1``, ``model_accuracy_cond1000_35``, ``top_cond1000``,
       ``top_identical_users``
   * - DR-8
     - The held first pilot symbol needs a second pilot value per RE, so the
       pilot RAM is busy every cycle.
     - minor
     - The first pilot symbol is conjugate-multiplied before it is held.
     - ``chest_unit``, ``top_two_symbol`` (two pages)
   * - DR-9
     - 4 KB of coefficients per PRB leave no room for exponents in the export
       record.
     - minor
     - Separate exponent table per region.
     - ``export_basic``, ``top_export_occasions`` (image and exponent
       entries against the model)
   * - DR-10
     - The smoothing look-ahead reaches PRB k+3, 96 cycles later, not 72.
     - minor
     - Budget corrected to 96.
     - readiness checker in every top-level test, ``top_full_4096``
   * - DR-11
     - AXI4-Lite answered during the hard reset, and a cut burst completed
       later against the old address.
     - minor
     - No port accepts a transfer during the hard reset. The memory behind
       the AXI4 master is reset with ``rst_n``.
     - top-level checker (no transfer in reset), ``top_hard_reset``,
       ``top_random_init_s5``
   * - DR-12
     - SINR beats of PRBs with a clamped pivot were not flagged.
     - minor
     - Pivot-floor flags on the SINR stream.
     - ``sinr_basic_s1`` (floored pivots), ``top_sinr_identical_users``
   * - DR-13
     - A masked calibration reference leaves the sweeps without an anchor,
       and one correction RAM lets an export mix two solutions.
     - minor
     - Commit rejects a masked reference. Corrections are double-buffered.
     - ``regs_full_s1`` (masked reference), ``cal_basic_s1`` (export lock),
       ``top_cal_dead_antenna``, ``top_cal_export``,
       ``top_cal_export_overlap`` (each solve finishes during an export)
   * - DR-14
     - A tag check against slice 0 zeroes the 15 good slices when slice 0 is
       the faulty one.
     - minor
     - Every slice is compared with the scheduler's delayed copy.
     - ``comb_random_s1`` (mismatch on slice 0), ``comb_formal``,
       ``top_tag_error_live`` (live slice 6 faulted, the other shares kept)
   * - DR-15
     - One-symbol occasions at symbols 12, 13 and 0 rewrite an H bank before
       a legal export under backpressure has finished.
     - minor
     - Rewrite and export positions compared PRB by PRB.
     - ``export_dr15``, ``export_dr15_vl`` (occasions at symbols 12, 13 and
       0 with memory backpressure)

Second review
-------------

A second reading of the plan and the requirements found the cases below.
Nothing was run for them. Each held for the plan, and the specification now
settles it.

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - SR-1
     - Layer 3 is allocated in PRBs 0 to 99 only. The smoothing FIR takes
       three sevenths of the PRB 99 estimate from PRBs without its pilots, so
       H is 0.57 of its true value. A second user taking layer 3 from PRB 100
       leaves the mask unchanged and mixes two channels.
     - serious
     - Allocation boundary bits per PRB and layer in the PRB table. Taps
       stop at allocation edges, which use the edge coefficient sets, and
       the noise residual uses only the PRB's own pilots.
     - ``chest_unit`` (boundary inside a mask), ``top_alloc_edge``
   * - SR-2
     - A live overflow cuts a PRB short. The arbiter waits for a PRB end that
       was dropped, backlog stalls, and the demapper cannot find the cut.
     - serious
     - TLAST ends every PRB packet. A reserved live queue entry holds a null
       beat (TKEEP zero, TLAST, dropped flag) that closes a cut packet.
     - ``det_random_s1`` (overflow with null beat), ``top_holdoff_backlog``
   * - SR-3
     - Comb 4 gives three pilots per PRB and 819 across the carrier. Where
       frequency-code pairs start was not defined, so a transmitter and the
       estimator can disagree and invert a layer in every second PRB.
     - serious
     - The code sign follows the global pilot index parity, and each comb-4
       PRB is despread with the overlapping pairs (0, 1) and (1, 2).
     - ``chest_unit`` (comb 4, both codes, odd and even PRBs),
       ``top_two_symbol``
   * - SR-4
     - The four antennas of a group transmit on four comb offsets, so the two
       directions of a pair are measured on different subcarriers. A 100 ns
       delay gives 3.2 degrees of error against a 0.5 degree limit.
     - serious
     - Each group transmits in four calibration symbols, stepping its
       antennas through all four offsets, and the responses are accumulated
       together.
     - ``model_cal_run`` (float64 against the true chains with 50 ns
       delays: 0.21 degrees with stepping, 1.84 without),
       ``model_cal_accuracy``, ``top_cal_run``
   * - SR-5
     - A slice misses the symbol in which a group transmits. Its h(i->j)
       terms are zero while h(j->i) are measured, biasing b_i by 0.6 dB with
       no flag.
     - serious
     - A valid bit per transmitting group and receiving slice. A pair enters
       the sums only when both directions are valid, and exclusions are
       reported in status.
     - ``top_cal_missed_symbol``, ``cal_half_groups_s3``

Calibration start and correction range
--------------------------------------

The change to the start of the sweeps and to the correction format was
worked through against the specification before the RTL was changed. The
cases below are the ones that the previous design failed or that the new
start has to route around. The figures of the first row are those that
``model_cal_accuracy`` gave for the old start. The changed plan was then
reviewed like the two plans above, from the requirements and the plan alone,
and its findings are CR-5 to CR-14. CR-5 was fixed before the change
landed, and CR-6 to CR-14 after it, CR-11 by a report rather than a rescale
(see the known-issues list).

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - CR-1
     - The sweeps start from ``b = 1``. After 8 sweeps at 35 dB with 16
       groups the corrections are 6.6 degrees and 13.5 dB from the true
       chain ratios, and about 200 sweeps are needed to come within 0.2
       degrees of the least-squares solution. The old target was read
       against float64 running the same few sweeps, which hid this.
     - serious
     - Each antenna starts from its own pair with the reference (phase 1),
       the reference group and antennas without a valid pair with the
       reference start through the phase-1 antennas (phase 2), and the
       target is read against the converged float64 solution.
     - ``cal_model_scan``, ``cal_basic_s1``, ``top_cal_run``
   * - CR-2
     - Transmit and receive chains spread over +-6 dB each, the reference's
       included, give ratios up to about +-24 dB against the reference. The
       int16 correction with 13 fraction bits saturates at 4 (12 dB) with no
       flag, and a ratio 24 dB below the reference loses the 0.05 dB target
       on its rounding.
     - serious
     - Corrections become int20 with 14 fraction bits (range +-32), a
       saturated correction sets its antenna's bit in ``CAL_SATURATED0`` or
       ``CAL_SATURATED1`` and counts in ``CNT_CAL_SAT``, and the export
       headroom rises from 2 to 5.
     - ``cal_saturate_s7`` (a saturated correction, its bit and its count),
       ``export_basic`` and ``export_calmix`` (random int20 corrections),
       ``top_cal_run``
   * - CR-3
     - A run is requested while the previous solve still sweeps. Its
       calibration symbols were not accumulated and left no trace.
     - moderate
     - Such a symbol is skipped and counted in ``CNT_CAL_SKIP``, and
       ``CAL_STATUS.SKIPPED`` is set. The first calibration symbol after the
       waiting solve starts arms the next run.
     - ``cal_back_to_back_s5`` (both orders)
   * - CR-4
     - The reference group's own antennas have no pair with the reference,
       and a masked antenna or a failed group pair can cut an antenna off
       from it. Starting them from the reference would divide by zero.
     - moderate
     - They start through the phase-1 antennas only, over their valid pairs,
       and start at 1 when they have none. Masked and flagged antennas never
       enter a start.
     - ``cal_basic_s1`` (a group cut from the reference group),
       ``cal_saturate_s7`` (two groups with an empty start set),
       ``cal_ref0_clear_s2``
   * - CR-5
     - Gauss-Seidel with only the reference held moves the error that all
       corrections share by about the reference's share of a row (1/60) per
       sweep. With the new start the corrections stayed 1.55 dB from the
       fixed point after 8 sweeps at 30 dB, and about 437 sweeps were needed
       to reach 0.05 dB, against a largest setting of 15.
     - serious
     - After every sweep the solve scales the solved antennas by one complex
       factor, the Galerkin projection of the remaining error onto the
       current corrections. Float64 reaches the target within 4 sweeps in
       every case of the study.
     - ``model_cal_sweeps``, ``model_cal_accuracy``, ``cal_model_scan``,
       ``cal_basic_s1``, ``top_cal_chains``
   * - CR-6
     - The reference has no valid pair (its group does not transmit with
       ``GROUPS`` = 8 and reference 40, or its slice reads back with ok
       clear). No antenna starts in phase 1, and the corrections are written
       with no anchor while ``CAL_DONE`` still pulses.
     - serious
     - A solve whose set ``P`` is empty fails after the precompute of
       subband 0: no start, sweep or correction write, no buffer switch and
       no ``CAL_DONE``. It reports every antenna flagged and none saturated
       and sets ``CAL_STATUS.NO_ANCHOR`` (bit 28) until a solve completes.
     - ``cal_no_anchor_s9``, ``cal_back_to_back_s5``, ``top_cal_no_anchor``
   * - CR-7
     - Symbols skipped while a solve waits do not advance the run position,
       so the next run arms on whatever calibration symbol follows, and a
       group's transmissions are accumulated as another group's with valid
       bits set.
     - serious
     - The unit keeps the position ``p`` modulo ``4 G``. Every calibration
       symbol that begins with ``ENABLE`` set advances it, accumulated or
       skipped, a write of ``CAL_CTRL`` and the resets clear it, and a run
       arms only at ``p = 0``. ``esm_cal_run_chk`` checks the arming
       position.
     - ``cal_position_s11``, ``cal_back_to_back_s5``, ``top_cal_position``,
       ``top_cal_skip``
   * - CR-8
     - The reference, mask, sweeps, ``S`` and ``SB_PRBS`` are read from the
       descriptor of the run, and the next run can arm about 3,400 cycles
       after a solve starts while a solve lasts up to about 180,000 cycles,
       so a new descriptor could change them mid-solve.
     - serious
     - The RTL already copied the five fields, the valid bits and the row
       exponents into the solve at its start and used only the copies. The
       specification now states it, and ``esm_cal_solve_chk`` checks that the
       copies hold through the solve.
     - ``cal_fields_s10``, ``top_cal_fields``
   * - CR-9
     - The unit document says the precompute never meets the next run's
       readback. After a waiting solve starts, a readback request can come
       about 1,000 cycles before the precompute ends (1024 points, cadence
       1, 8 PRBs, 8 subbands). The guard holds it, so no data is lost.
     - minor
     - The unit document now gives the earliest readback of the next run,
       about 1,000 cycles before an eight-subband precompute ends, and the
       guard that holds it. ``esm_cal_run_chk`` asserts that a request rises
       only after a cycle in which the precompute left the response RAM, and
       its cover point ``cover_guard_holds`` marks a request that the guard
       holds.
     - ``cal_guard_s13`` (a request that the guard holds for 2,100
       cycles); the assertion runs in every calibration test
   * - CR-10
     - The specification and the unit document state the skip condition
       differently (the arming cycle, the last group's readback), and a skip
       meeting a ``CAL_CTRL`` write has no stated outcome.
     - minor
     - The specification states one rule: a calibration symbol whose first
       RE comes with ``ENABLE`` set and no run armed is skipped and advances
       ``p``, a run never arms in the cycle of a symbol's first RE, and a
       skip in the cycle of a write of ``CAL_CTRL`` is counted, leaves
       ``SKIPPED`` set and leaves ``p`` at 0. The interface refers to it, and
       the unit document follows it.
     - ``cal_back_to_back_s5``, ``cal_position_s11`` (skips up to position
       0), ``cal_control_s12`` (a skip in the cycle of the write that sets
       ``ENABLE``)
   * - CR-11
     - A flagged antenna keeps a correction solved against an older
       reference when the reference changes.
     - minor
     - A flagged antenna still keeps its correction unscaled. The unit keeps
       the reference of every antenna's corrections in the current buffer,
       and ``CAL_STALE0`` and ``CAL_STALE1`` (``0x09054``, ``0x09058``) name
       the antennas whose reference is not that of the solve that made the
       buffer current. They change with ``CAL_DONE``, and
       ``esm_cal_chk`` checks that they change only then and name only
       flagged antennas. A rescale was not built: it needs a complex
       reciprocal of a correction per subband and a rounding on every kept
       word, and the correction it divides by can itself be kept, saturated
       or zero.
     - ``cal_back_to_back_s5``, ``cal_control_s12``, ``top_cal_fields``
       (the stale words of the window)
   * - CR-12
     - The specification said the export headroom of 5 keeps corrections up
       to 32 from saturating. A correction of 31.9 at -45 degrees with a
       full-scale coefficient gives 46,195 and saturates.
     - minor
     - The specification now gives the real bound (about 22.6). Export
       saturations are not counted.
     - none, a statement of the specification
   * - CR-13
     - When the saturated, flagged and excluded reports change, and whether
       ``CNT_CAL_SAT`` counts corrections of a solve that a datapath reset
       abandons, is not stated.
     - minor
     - The reports change together when a solve ends, at the buffer switch
       or at the end of a failed solve, and ``CNT_CAL_SAT`` counts a solve's
       saturated corrections from ``CAL_DONE`` on, one per cycle, so a solve
       that a datapath reset abandons changes none of them.
     - ``cal_no_anchor_s9`` (reports of failed and completed solves),
       ``cal_ref0_clear_s2`` (a solve abandoned by a datapath reset, with
       background reads of the reports), ``cal_control_s12`` (a datapath
       reset before and one right after ``CAL_DONE`` of a solve with
       saturated corrections)
   * - CR-14
     - The row pipeline's stage list counts a complex multiply as one stage.
       The wait it sizes is still safe.
     - minor
     - The unit document now counts the three stages of the complex
       multiplier, 12 register stages from the Q RAM read to the ``b`` write,
       and gives the scaling by ``alpha`` the same three-stage multiplier and
       67 cycles per subband and sweep (the schedule's sum already used 67).
     - none, a statement of the unit document
