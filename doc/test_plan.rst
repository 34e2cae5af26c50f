Test plan
=========

Every test is one line of ``dv/tests.list`` and runs with ``make test``. A
test is self-checking and exits non-zero on a failure. Expected values come
from the bit-true model in ``dv/model`` or from an independent float64
implementation (NumPy and SciPy), never from the design. Tests that fail on
the current design stay in the list and are named in the known-issues list.

Unit tests
----------

The FFT and the LDL^H engine have full unit testbenches, because a fault in
either is hard to localize at the top level. The other units have small unit
tests for the rules that the top-level tests reach only rarely.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Area
     - What is checked
   * - Common modules
     - FIFO, skid buffer, RAM wrappers in flop and macro form, complex
       multipliers against wide-integer products
   * - Register file
     - reset value and access of every register, bank states, commit checks
       including the transition check and the PRB table check (slots without
       an occasion with equal and differing tables and carriers, right after
       the hard reset and at and beyond ``n_PRB``), same-cycle strobe,
       commit and write, a host read of the active PRB table beside a shadow
       PRB write, PRB entries reading zero after the hard reset, counters,
       interrupt masking, datapath reset sequence, access in the first cycle
       after reset, agreement of the C header, the register package and the
       include file, and in both builds the ``CAL_CTRL`` change pulse under
       byte strobes and the ``CAL_EVENTS`` clear against a solution or a skip
       in each cycle around the write's apply cycle (``regs_cal_full`` and
       ``regs_cal_base``, with a model of the two registers in the
       testbench)
   * - Scheduler
     - timeline at every size and cadence, the long CP of symbol 0, RE order,
       symbol kinds, regions, bank bits, windows, prefetch lead, expected
       link alignment, backlog gating, early strobe, release of a retiring
       bank when the readers' busy bits fall (held past 4,096 cycles by a
       busy reader) and at a datapath reset
   * - Ingest and demapper
     - alignment window edges, wrong symbol number, cut symbol, CP removal,
       gain rounding and saturation, masked antenna, intake stop,
       normalization, routing, RE buffer regions
   * - FFT
     - every size, four interleaved channels, exponents, back-to-back symbols
       with the shortest CP, size change with samples in flight, against
       numpy.fft
   * - Estimator and matched filter
     - comb 2 and 4, both frequency codes in odd and even PRBs, time codes,
       allocation boundaries inside a mask, missed pilot symbol, H^H y and
       H^H H against float64
   * - Combining network
     - float64 sums, latency, tag mismatch on slice 0, ok flags, noise sum
   * - LDL^H engine
     - random Hermitian matrices up to and beyond condition number 1,000,
       masks of 1 to 16 layers, 273 PRBs back to back, identical users on
       the pivot floor, against scipy.linalg.cholesky
   * - Detection engine
     - substitution against scipy.linalg.solve_triangular, TKEEP, TUSER and
       TLAST, live overflow with the null beat, backlog credit, arbiter
       boundaries, flush sequence, random backpressure, each RAM delay line
       against a ring of its past inputs, and the skid budget
       (``det_budget_s4``): hold-offs of 256 cycles that start when a given
       beat is presented (first beat of a PRB, mid-PRB, between bursts, and
       inside a backlog packet with a live burst due one cycle later) lose
       no beat, and one of 400 cycles drops and counts its symbol
   * - Calibration accumulator and slice readback
     - exact sums with exponents, all four steps, both buffers, one to eight
       subbands, ok flags, int24 normalization, FIFO pops with gaps, H reads
       through a busy port, against a reference written from the
       specification
   * - Calibration unit
     - run control, readback of groups, valid bits, masked and flagged
       antennas, the start passes (phase 1 and phase 2 with a failed pair
       to the reference group), the default sweeps, the solve against its
       bit-true reference and against float64 with the same start and
       sweeps, the distance from the converged float64 solution, saturated
       corrections and their count, symbols skipped while a solve waits and
       the next run armed after it, the correction lock, run and solve
       aborts (by ``ENABLE``, by a write of ``CAL_CTRL`` and by a datapath
       reset), the stale report of kept corrections, the readback guard, the
       2,048-word host window, random initial state
   * - Readback multiplexer and export
     - image and exponent entries, ring, bursts, SLVERR, the overtaking case
       of DR-15 under memory backpressure, a dropped waiting occasion, flush
       in mid-burst, hard reset, calibration requests between H requests
   * - SINR unit
     - random factors of the bit-true model with 1 to 16 layers and floored
       pivots, against its reference and float64, random TREADY, a drop and
       recovery, a cut PRB, flush with the stream stalled, the rate of one
       PRB per 24 cycles with detection loads, detection never waiting

Review cases
------------

Every finding of the design review has a covering test, listed in the design
review document. The cases of the second review map to these tests:

* allocation edges in smoothing: estimator unit test with a boundary inside a
  mask, and a top-level test with two users on one layer in adjacent ranges;
* a live overflow that cuts a PRB: detection unit test of the null beat, and
  a top-level hold-off during a backlog drain;
* comb-4 cover codes: estimator unit test with both codes and PRBs of odd and
  even first pilot index;
* calibration subcarriers and missed calibration symbols:
  ``model_cal_run`` against the channel generator's true gains with delay,
  with and without stepping, and ``top_cal_missed_symbol``;
* calibration start, common-mode correction and range:
  ``model_cal_accuracy`` and ``model_cal_sweeps`` against the converged
  float64 solution (``model_cal_sweeps`` also checks that the corrected
  sweeps reach the same fixed point as the plain ones),
  ``top_cal_chains`` and ``top_cal_saturated`` bit for bit against the
  model;
* a calibration run requested during a solve: ``top_cal_skip`` and
  ``top_cal_wait_run``.

The cases of the calibration change map to these tests:

* the start near the solution and the target against the converged float64
  solution: ``cal_model_scan`` and ``cal_basic_s1``;
* the correction range and its saturation flag: ``cal_saturate_s7`` and the
  export unit tests with random int20 corrections;
* a run requested while a solve waits, both orders: ``cal_back_to_back_s5``;
* a solve whose reference has no valid pair outside its group fails:
  ``cal_no_anchor_s9`` (a reference in a group that does not transmit, and
  one whose group is read back failed, then a completed solve that clears
  ``NO_ANCHOR``), ``cal_back_to_back_s5`` (a waiting run of one group) and
  ``top_cal_no_anchor``;
* the calibration symbol position: ``cal_position_s11`` (a run requested
  while a solve waits, whose solve ends inside a group cycle, armed at the
  next position 0 with its groups in order), ``cal_back_to_back_s5``,
  ``top_cal_position`` and ``top_cal_skip``, with ``top_cal_wait_run`` for
  the other order;
* the fields that a solve copies at its start: ``cal_fields_s10`` (the next
  run's symbols with another reference, mask, sweeps, ``S`` and
  ``SB_PRBS`` arrive during a solve, which is read back while that run
  plays) and ``top_cal_fields``;
* writes of ``CAL_CTRL`` and datapath resets around a solve:
  ``cal_control_s12``, four runs. A solve with saturated corrections is
  abandoned by a datapath reset about 256 cycles before its ``CAL_DONE``
  and must count none of them, a completed solve gets a datapath reset
  right after its ``CAL_DONE`` and must still count all of them, a write of
  ``CAL_CTRL`` at position 4 abandons a run, whose broadcast must return to
  step 0 and buffer 0, and ``ENABLE`` is set by a write in the cycle of a symbol's
  first RE, so that symbol is skipped and counted with ``SKIPPED`` set,
  and the run arms after it at position 0. Every write at the start of a
  run that finds a run armed at position 0 must leave it armed.
  ``top_cal_rewrite`` changes ``CAL_CTRL`` at the top level in the middle
  of a run, once between symbols (``GROUPS`` changed and set back) and once
  with a symbol in flight (``ENABLE`` cleared and set again);
* writes that leave a run going: ``top_cal_ack`` rewrites ``CAL_CTRL``
  with the value it reads (``SOLVED`` set, the fields unchanged) while a
  symbol of a run is in flight, and acknowledges ``CAL_EVENTS.SOLVED``
  between two symbols of the same run, whose corrections must then equal
  the model's. ``top_cal_position`` acknowledges ``SOLVED`` and ``SKIPPED``
  in the run that follows a skip, and a later skip must set ``SKIPPED``
  again. In the unit tests ``SKIPPED`` stays set from the first skip to the
  hard reset, because the unit testbench never writes ``CAL_EVENTS``;
* the reference of kept corrections: ``cal_back_to_back_s5``,
  ``cal_control_s12`` and ``top_cal_fields`` (antenna 3) flag antennas
  whose corrections an earlier solve made against another reference, and
  ``CAL_STALE0`` and ``CAL_STALE1`` are compared with the model, as is
  every window word. The other top-level calibration tests read them as
  zero;
* a reference whose pairs are read back valid but carry nothing fails the
  solve with ``SILENT_REF``: ``cal_silent_ref_s14``, five runs. A completed
  solve is followed by a reference that is silent in both subbands, a
  reference whose group does not transmit (``NO_ANCHOR``), a reference
  that is silent in subband 1 alone and a completed solve, so that each
  failure follows the other cause and each status bit is cleared once by
  the other failure and once by a completed solve. The checker requires the
  model to fail each of the three runs for the cause it was built for, and
  compares the window (status, flags, valid bits, kept corrections) and
  the export reads after every run with the model.
  ``top_cal_silent_ref`` plays a dead, unmasked reference antenna at the
  top level after a completed solve with another reference;
* the readback guard: ``cal_guard_s13`` plays symbols 3,316 cycles apart,
  shorter than the shortest real symbol (about 4,400 cycles), so the first
  readback request of a run that arms as an eight-subband solve starts
  comes about 2,000 cycles before that solve's precompute ends. The checker
  requires the request within 64 cycles of the precompute's end by the
  schedule of the unit document (1,793 cycles per subband from four cycles
  after the last response word) and both solves to match the model;
* the common-mode correction after every sweep: every calibration unit test
  compares the window and the export reads with the bit-true model, and
  ``cal_model_scan`` measures the model against the converged float64
  solution;
* the corner branches of the common-mode correction (a zero denominator, a
  saturated ``alpha``, a saturated ``v_i`` and a clamped shift of ``alpha``):
  ``cal_common_mode_s8``, four runs with a few antennas and chosen
  responses, one per branch. Its checker fails unless the model takes the
  branch that each run was built for, and, for the first three, unless
  replacing the branch by a plain alternative (``alpha`` of 0, wrapping
  instead of saturating) would change the expected corrections. A
  reference that transmits nothing gives a zero denominator too, but it is
  a silent reference, whose solve fails, so the zero denominator now comes
  from links that a search of the model found, with a reference that is
  not silent;
* ``CAL_STATUS.BUSY`` without a gap from the end of a run's last symbol to
  the end of its solve: ``top_cal_busy`` plays two runs of one group, with
  one subband in slot 0 and two in slot 1, and reads ``CAL_STATUS`` back to
  back (``+cal_busy_poll=2``) from the start of slot 0 until both solves have
  ended. From the first read in which ``RUN_SYMBOL`` has left 3, every read
  must show BUSY until a read shows the solve's reports changed, and that
  read and the later ones must show it clear. BUSY must also be clear
  before each run ends. The test fails unless it sees both run ends and both
  solve ends with answers at most 64 cycles apart around them. With one
  group no pair is valid in both directions, so both solves fail with
  ``NO_ANCHOR``, and antenna 9 is masked in slot 1 so that the second
  solve's end changes ``EXCLUDED``. A completed solve is not polled.

Cover points
------------

The top testbench counts the test plan's cover points itself, because the
simulator counts no coverage and Verilator's covergroups report nothing
usable. The points are listed in ``dv/coverage/cover_points.txt``. A passing
top-level test writes its counts to ``cover.txt`` in its output folder, and
``make coverage`` merges the files of the top-level tests that passed in the
last ``make test``, writes the table of points and hitting tests to
``build/coverage/cover_points.txt`` and fails, naming every point that no
test hit. To merge them alone, use::

   python3 dv/coverage/run_coverage.py --points-only

The testbench counts three kinds of point:

* the descriptor of every slot it plays, from the list that the model writes
  for each slot (``cover_slots.txt``): FFT size, cadence, symbol kinds,
  occasion lengths, comb, the smoothing coefficient set of every layer and
  PRB of an occasion, masks and allocation boundaries;
* the flags of the layer beats that the sink accepts, the counters it reads
  at the end and the state of the sink when it requests a datapath reset;
* the code of every ``COMMIT_STATUS`` it reads after a commit.

The calibration unit checker (``dv/unit/cal/check_cal.py``) writes a
``cover.txt`` of its own with the ``cal_`` points. Four of them are the
corner branches of the common-mode correction that the bit-true model took
on the test's stimulus. The unit itself is not probed, so such a point
counts a branch whose outcome the test then compared bit for bit in the
window and the export reads. A one-line fault in the unit that breaks each
of the four branches (``alpha`` of 0 for a zero denominator, no
saturation of ``alpha``, no saturation of ``v_i`` in the common-mode pass,
and the upper clamp of the shift moved from 75 to 60) was applied to a copy
of the tree, and ``cal_common_mode_s8`` failed with every one of them. That
was done with the earlier stimulus of the zero denominator and has not been
repeated with the present one. The other points are counted by the checker
from the testbench's events and the model: a symbol skipped in the cycle of
a write of ``CAL_CTRL``, an abandoned solve that the model shows to have
saturated corrections, a readback request held to the end of the
precompute, and a solve that fails for each of its two causes. The top
testbench counts the host writes of ``cal_ctrl.txt`` by kind (a write of
``CAL_CTRL`` that changes ``ENABLE`` or ``GROUPS``, one that keeps them,
and a write of ``CAL_EVENTS``), and the two failure points from
``CAL_STATUS`` at the end of a passing test, whose final reads compared
that word with the model. ``make coverage`` merges the cover file of every passing test
that leaves one, the top-level tests and these unit tests alike.

The table names for each point the test designed to hit it. A slot point is
hit by every test that plays such a slot, and the table gives one of them.

.. list-table::
   :header-rows: 1
   :widths: 26 40 34

   * - Point
     - Hit when
     - Test
   * - ``size_1024``, ``size_2048``, ``size_4096``
     - a slot is played at that FFT size
     - ``top_one_symbol``, ``top_cadence2``, ``top_full_4096``
   * - ``cadence_1``, ``cadence_2``, ``cadence_4``
     - a slot is played at that cadence
     - ``top_one_symbol``, ``top_cadence2``, ``top_cadence4``
   * - ``symbol_empty``, ``symbol_data``, ``symbol_pilot``, ``symbol_cal``
     - a played slot has a symbol of that kind
     - ``top_port_skew``, ``top_one_symbol``, ``top_one_symbol``,
       ``top_cal_export``
   * - ``occasion_1``, ``occasion_2``
     - an occasion of one or two pilot symbols
     - ``top_one_symbol``, ``top_two_symbol``
   * - ``comb_2``, ``comb_4``
     - an occasion on comb 2 or comb 4
     - ``top_comb2_override``, ``top_one_symbol``
   * - ``smooth_lL_rR`` (16 points)
     - a layer of an occasion's PRB takes the smoothing coefficient set with
       ``L`` PRBs of its allocation below and ``R`` above (3 for three or
       more)
     - ``top_mask_changes``, ``top_alloc_edge`` and ``top_comb2_override``
       together
   * - ``mask_1_layer``, ``mask_16_layers``, ``mask_empty``
     - a PRB below ``NPRB`` with one layer, 16 layers or none
     - ``top_mask_changes``, ``top_two_symbol``, ``top_mask_changes``
   * - ``alloc_boundary``
     - a boundary bit set where the layer is in the masks of the PRB and the
       one below
     - ``top_alloc_edge``
   * - ``floored_pivot``
     - a layer beat with the floored flag
     - ``top_identical_users``
   * - ``tag_error``
     - ``TAG_ERR`` is not zero at the end
     - ``top_tag_error``, ``top_tag_error_live``
   * - ``incomplete_re``
     - a layer beat with the incomplete flag
     - ``top_dead_port``
   * - ``live_drop_null_beat``
     - a null beat with the dropped flag
     - ``top_holdoff_backlog``
   * - ``live_drop_no_null_beat``
     - ``LIVE_DROP`` above the count of dropped null beats
     - ``top_holdoff_drop``
   * - ``backlog_discard``
     - ``BACKLOG_DISCARD`` is not zero at the end
     - ``top_backlog_discard``
   * - ``dp_reset_sink_stalled``
     - a datapath reset is requested while the sink holds a valid beat
     - ``top_soft_reset``
   * - ``commit_code_0``
     - a commit passes
     - every top-level test
   * - ``commit_code_1``
     - a commit while the shadow is committed or retiring
     - ``top_commit_codes``
   * - ``commit_code_2`` to ``commit_code_7``, ``commit_code_9`` to
       ``commit_code_12``, ``commit_code_16`` to ``commit_code_18``
     - ``COMMIT_STATUS`` reads the code after a refused commit
     - ``top_commit_codes``
   * - ``commit_code_8``, ``commit_code_13``
     - the same
     - ``top_random_v3_s16``, ``top_random_v3_s10``
   * - ``commit_code_14``
     - the same
     - ``top_full_cal_fields``
   * - ``commit_code_15``
     - the same
     - ``top_slot_1024c1_rejected``
   * - ``commit_code_19``
     - the same
     - ``top_mask_rule``
   * - ``cal_alpha_zero_den``
     - the common-mode denominator of a sweep is zero and ``alpha`` is 1
     - ``cal_common_mode_s8``
   * - ``cal_alpha_sat``
     - ``alpha`` saturates to int24
     - ``cal_common_mode_s8``
   * - ``cal_common_v_sat``
     - a ``v_i`` of a common-mode pass saturates to int25
     - ``cal_common_mode_s8``
   * - ``cal_alpha_shift_clamp``
     - the shift of ``alpha`` is clamped
     - ``cal_common_mode_s8``
   * - ``cal_ctrl_skip``
     - a calibration symbol skipped in the cycle of the write that sets
       ``ENABLE``
     - ``cal_control_s12``
   * - ``cal_abort_saturated``
     - a solve with saturated corrections abandoned by a datapath reset
     - ``cal_control_s12``
   * - ``cal_readback_guard``
     - a readback request held until the precompute before it ends
     - ``cal_guard_s13``
   * - ``cal_fail_no_anchor``
     - a solve fails because the reference has no valid pair outside its
       group
     - ``cal_no_anchor_s9``, ``cal_back_to_back_s5``,
       ``cal_silent_ref_s14``, ``top_cal_no_anchor``
   * - ``cal_fail_silent_ref``
     - a solve fails because the reference is silent in a subband
     - ``cal_silent_ref_s14``, ``top_cal_silent_ref``
   * - ``cal_ctrl_write_changes``
     - a write of ``CAL_CTRL`` during the run changes ``ENABLE`` or
       ``GROUPS``
     - ``top_cal_rewrite``
   * - ``cal_ctrl_write_keeps``
     - a write of ``CAL_CTRL`` during the run leaves ``ENABLE`` and
       ``GROUPS`` as they were
     - ``top_cal_ack``
   * - ``cal_events_write``
     - a write of ``CAL_EVENTS`` during the run
     - ``top_cal_ack``, ``top_cal_position``

Line and branch coverage
------------------------

``make coverage`` runs every test of ``dv/tests.list`` that uses
``make vsim``, with Verilator's line and branch coverage, merges their
coverage files with ``verilator_coverage`` and prints the figures of every
design file and the total. The report is written to
``build/coverage/report.txt`` and the annotated sources to
``build/coverage/annotated``. The target is 90% of lines and 90% of branches,
and the run fails below it, when a test fails or when a test leaves no
coverage file. ``COVERAGE_JOBS`` sets how many tests run at a time (2 by
default). To merge the files that earlier runs left, without running the
tests again, use::

   python3 dv/coverage/run_coverage.py --no-run

Verilator counts one line point per block of statements and one branch point
per arm of an ``if`` or ``case``. Continuous assignments and instances carry
no point, so a file that holds only those (``esm_top``, ``esm_slice``,
``esm_fft``) is listed without figures. A point is covered when any instance
reached it.

The Verilator tests are ``top_one_symbol_vl`` and the unit tests with
``vl`` or ``vsim`` in their names. The unit tests added for coverage replay
the stimulus generators of the unit testbenches with their own seeds. They
pass ``-f dv/verilator/unit.f``, which compiles the model without
optimization, because their builds take far longer than their runs. The
largest file of the LDL^H unit build took 80 s of processor time to compile
with ``-Os`` and 7 s without optimization.

Points are excluded only in ``dv/coverage/exclusions.txt``, one rule a line,
each with its reason. A rule names a file pattern and either every line,
a line range or the functions ``function:NAME,NAME``.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Excluded
     - Reason
   * - ``rtl/common/macros/*``
     - simulation models of the SRAM macros, which the library provides
   * - ``rtl/tables/*``
     - constant tables, one case item per entry, read by data
   * - constant functions of ``esm_ram_sp``, ``esm_ram_1r1w``, ``esm_mf``
       and ``esm_det_solve``
     - evaluated while the parameters are elaborated and never called at
       run time

Verilator build of the top testbench
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``top_one_symbol_vl`` builds with ``-f dv/verilator/tb_top.f``. The
configuration builds ``esm_slice`` as one hierarchical block, keeps the
repeated units out of line, counts no coverage in the tables and the SRAM
models, splits the generated C++ into 32 groups that compile in parallel,
and compiles the run-time code with ``-O1`` and the settle and reset code
without optimization.

The slice is verilated and compiled once, as a library, and the top model
holds sixteen instances of it. This works because every slice is the same
module: ``esm_top`` selects each slice's gains and antenna mask bits from the
descriptor banks and passes them in through ports, and no slice parameter
remains. Verilator verilates a block with every file of the command line and
refuses a block build with ``--timing`` when one of them contains a delay,
which ``tb_top.sv`` and the testbench package do. The launcher
``dv/verilator/hier_verilator.sh`` therefore verilates each block without
the files of ``dv/tb`` and passes the verilation of the top through
unchanged. The checkers that are bound inside the slice are compiled into
the block. The launcher also keeps each block's model alive after its final
process. The generated wrapper deletes the model there, and the coverage
file is written after the final processes, so the run crashed while it
wrote the slice's counters. Before the launcher passes the top through, it
touches the top's makefile. When the sources have been touched but not
changed, Verilator can leave that makefile older than the new block wrapper,
and the build that the top's verilation starts then called the launcher
again until Verilator stopped it at 17 levels.

Coverage is counted as before. The points inside the slice carry the
hierarchy ``tb_top.dut.g_slice[*]``, and a point is covered when any of the
sixteen instances reached it. The flat and the hierarchical build of
``top_one_symbol_vl`` gave the same 3,836 design points and hit the same
ones (only the hit counts of 11 branches of continuous assignments differ,
because such a count depends on how often the expression is evaluated),
and ``make coverage COVERAGE_REUSE=1`` gave the same figure for every unit
with either file, 97.4% of lines and 95.3% of branches in total.

The figures below were measured with ``VSIM_COVERAGE=1 make test
TESTS=top_one_symbol_vl`` and with ``make vsim`` on the command of that
test, on the same RTL. Other jobs shared the cores in every run (a load
average of 38 to 58 on eight cores), so the wall-clock times are upper
bounds. The two-core run got 47% of one core on average.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Step
     - Flat, 3 jobs on 6 shared cores
     - Hierarchical, 3 jobs on 6 shared cores
     - Hierarchical, ``make test`` on 2 shared cores
   * - Generated C++
     - 188 MB in 498 files
     - 80 MB in 288 files, and 8.8 MB in 116 files for the slice
     - the same
   * - Verilation of the slice
     - none
     - 9 s
     - 13 s
   * - Verilation of the top
     - 177 s
     - 197 s, beside the compile of the slice
     - 205 s, beside the compile of the slice (155 s)
   * - C++ compile and link of the top
     - 669 s
     - 738 s
     - 591 s
   * - Whole build
     - 858 s
     - 961 s
     - 834 s
   * - Run of the test
     - 84 s
     - 176 s
     - 69 s
   * - Processor time of build and run
     - 572 s
     - not taken
     - 427 s

The wall-clock times of the two runs with three jobs in the table were
taken at different loads (the load fell from 40 to 20 during the flat run),
and they do not compare the two builds. Both builds were therefore run once
more from an empty folder, with three jobs on six cores at a load of 2 to
16, where the load changed the figures several times over:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Step
     - Flat
     - Hierarchical
   * - Verilation
     - 71 s
     - 4 s for the slice, 25 s for the top
   * - C++ compile and link of the top
     - 131 s
     - 81 s
   * - Whole build
     - 205 s
     - 117 s
   * - Run of the test
     - 84 s
     - 69 s

The hierarchical build takes 43% less time than the flat build, and its
run 18% less. In the loaded runs the processor time of build and run fell by
a quarter and the generated C++ by half. The verilation of the top and the
compile of the slice overlap, so the build is bounded by the verilation of
the top followed by the compile of the top.

When neither the sources nor the options have changed, Verilator skips the
verilation and ``make`` the compile, so a second run takes only the run
time.

Results
~~~~~~~

In the CI runs of the README on 2 and 8 cores (``make coverage
COVERAGE_REUSE=1`` after ``VSIM_COVERAGE=1 make test``), coverage passed
with 97.4% of lines (1,850 of 1,899 points) and 95.8% of branches (1,939
of 2,024) over 29 coverage files, and every one of the 73 cover points was
hit. The per-unit table
below is from an earlier run on older sources, with fewer units and tests.

That earlier ``make coverage COVERAGE_JOBS=2`` passed with 97.4% of lines
(1,558 of 1,600 points) and 95.5% of branches (1,649 of 1,726). It took 3 min 47 s,
because Verilator reused the builds of earlier runs. A run from a clean
``build`` folder builds every testbench as well, which the top testbench
dominates. The "before" figures are those of the same RTL with the earlier
test set and exclusions (``top_one_symbol_vl``, the four common-module
tests, ``calacc_unit_vl``, ``comb_vsim_s4``, ``export_dr15_vl``,
``cal_basic_vl_s4``, ``sinr_vl_s5`` and ``tb_top_selftest_vl``), merged by
``run_coverage.py --no-run``: 81.3% of lines (1,333 of 1,640) and 85.5% of
branches (1,482 of 1,734).

========================  ==========  ==========  ==========  ==========
Unit                      Lines       Branches    Lines       Branches
                          before %    before %    after %     after %
========================  ==========  ==========  ==========  ==========
``esm_cal``               92.3        100.0       100.0       100.0
``esm_cal_cor``           84.6        96.4        92.3        100.0
``esm_cal_pre``           87.9        100.0       97.0        100.0
``esm_cal_qword``         80.0        86.7        93.3        86.7
``esm_cal_run``           81.8        92.9        97.0        95.2
``esm_cal_solve``         90.0        100.0       95.0        100.0
``esm_cal_sweep``         85.2        82.0        96.3        82.0
``esm_calacc``            100.0       95.5        100.0       95.5
``esm_chest``             76.9        75.0        100.0       100.0
``esm_chest_despread``    90.0        93.8        100.0       100.0
``esm_chest_fir``         100.0       93.8        100.0       100.0
``esm_chest_hram``        80.0        78.6        100.0       100.0
``esm_chest_noise``       88.5        75.0        92.3        92.9
``esm_chest_out``         89.5        100.0       100.0       100.0
``esm_chest_pilot``       83.3        70.0        100.0       100.0
``esm_chest_smooth``      87.5        100.0       100.0       100.0
``esm_cmul2``             100.0       100.0       100.0       100.0
``esm_cmul3``             100.0       100.0       100.0       100.0
``esm_comb``              100.0       100.0       100.0       100.0
``esm_comb_node``         90.9        100.0       90.9        100.0
``esm_demap``             83.3        72.7        100.0       100.0
``esm_det``               54.5        50.0        100.0       90.9
``esm_det_output``        79.5        86.8        95.5        92.1
``esm_det_queue``         83.3        100.0       100.0       100.0
``esm_det_regfifo``       88.9        100.0       100.0       100.0
``esm_det_solve``         81.8        92.9        95.3        100.0
``esm_det_stage``         77.5        100.0       92.5        100.0
``esm_export``            75.0        100.0       100.0       100.0
``esm_export_axi``        80.0        95.8        100.0       100.0
``esm_export_cor``        80.8        100.0       100.0       100.0
``esm_export_occ``        81.2        93.8        100.0       93.8
``esm_export_req``        86.4        90.6        100.0       93.8
``esm_fft_front``         82.1        75.9        100.0       100.0
``esm_fft_path``          66.7        100.0       100.0       100.0
``esm_fft_rotate``        78.9        100.0       89.5        100.0
``esm_fft_stage``         84.6        100.0       100.0       100.0
``esm_fft_store``         80.4        75.0        95.7        100.0
``esm_fifo``              100.0       93.8        100.0       93.8
``esm_ingest``            73.5        77.8        100.0       100.0
``esm_ldl``               93.3        100.0       100.0       100.0
``esm_ldl_engine``        95.9        90.5        100.0       91.9
``esm_ldl_floor``         100.0       75.0        100.0       75.0
``esm_ldl_fram``          86.7        96.7        100.0       96.7
``esm_ldl_mac``           96.3        80.0        100.0       82.5
``esm_ldl_norm``          82.8        81.9        94.8        95.8
``esm_ldl_recip``         90.9        100.0       100.0       100.0
``esm_mf``                70.5        92.2        90.0        100.0
``esm_ram_1r1w``          12.5        66.7        100.0       80.0
``esm_ram_sp``            9.1         66.7        100.0       80.0
``esm_rbmux``             77.8        83.3        100.0       96.7
``esm_rbslice``           100.0       100.0       100.0       100.0
``esm_regs``              100.0       100.0       100.0       100.0
``esm_regs_bank``         66.7        66.7        100.0       100.0
``esm_regs_check``        92.9        100.0       100.0       100.0
``esm_regs_desc``         67.9        97.5        100.0       100.0
``esm_regs_events``       90.9        95.0        100.0       100.0
``esm_regs_opt``          33.3        30.0        100.0       70.0
``esm_regs_read``         52.6        38.2        97.4        94.1
``esm_regs_tables``       100.0       86.7        100.0       100.0
``esm_regs_write``        58.6        51.9        96.6        85.2
``esm_rst_sync``          100.0       100.0       100.0       100.0
``esm_sched``             100.0       100.0       100.0       100.0
``esm_sched_backlog``     79.3        45.8        100.0       87.5
``esm_sched_bank``        81.8        100.0       100.0       100.0
``esm_sched_issue``       85.7        100.0       100.0       100.0
``esm_sched_launch``      81.5        93.8        100.0       100.0
``esm_sched_link``        90.9        100.0       100.0       100.0
``esm_sched_queue``       83.3        100.0       100.0       100.0
``esm_sched_timeline``    79.4        83.3        91.2        100.0
``esm_sinr``              83.3        92.6        97.6        92.6
``esm_sinr_engine``       85.7        94.8        94.0        94.8
``esm_sinr_log``          81.8        100.0       86.4        100.0
``esm_sinr_out``          85.7        87.5        100.0       100.0
``esm_skid``              100.0       100.0       100.0       100.0
total                     81.3        85.5        97.4        95.5
========================  ==========  ==========  ==========  ==========

Every file is at 90% of lines or more except ``esm_fft_rotate`` (89.5%) and
``esm_sinr_log`` (86.4%).
Branches stay below 90% in ``esm_cal_qword``, ``esm_cal_sweep``,
``esm_ldl_floor``, ``esm_ldl_mac``, ``esm_regs_opt``, ``esm_regs_write``,
``esm_sched_backlog`` and in the out-of-range reads of the RAM wrappers. The
report lists the lines of their missed points.

The Verilator unit tests build with coverage in ``make test`` as well, so
``make coverage`` run after ``make test`` reuses every build and adds only
the runs.

Top-level tests
---------------

The top-level testbench ``tb_top`` in ``dv/tb`` plays one case of the bit-true
model through ``esm_top`` and checks every output against the model. A test
first runs ``dv/model/run_case.py`` on a case file of ``dv/tests/cases``. The
script writes the port samples, the register list, the expected layer beats
and the expected counters into ``build/test/NAME``, and the testbench reads
them from there. The test lines are in ``dv/unit/top/tests.list``. You can run
one by hand, for example::

   python3 dv/model/run_case.py dv/tests/cases/top_one_symbol.json build/test/top_one_symbol
   make -s sim TB=tb_top F=dv/tb/top.f SEED=1 \
       SIMARGS="+case=build/test/top_one_symbol +seed=1" OUT=build/test/top_one_symbol

Random cases come from ``dv/model/random_case.py``. Version 3 draws slots of
1024 and 4096 points at cadences 1, 2 and 4, refused commits in mid-sequence,
slots without an occasion, port gaps, port skew inside and just past the
64-cycle window, early strobes, a datapath reset at a random point, the SINR
stream and the export, and random backpressure on the layer stream, the SINR
stream and the AXI4 memory. The generator writes the testbench's plusargs
beside the case, and the test line reads them::

   python3 dv/model/random_case.py gen --version 3 --seed 10 build/test/v3/case.json
   python3 dv/model/random_case.py run --no-float build/test/v3/case.json build/test/v3
   make -s sim TB=tb_top F=dv/tb/top.f SEED=310 OUT=build/test/v3 \
       SIMARGS="+case=build/test/v3 +seed=310 +expect=sinr,export,reads $(cat build/test/v3/plusargs.txt)"

SINR beats, the export image and the register reads are compared bit for bit,
except that under the random backpressure SINR drops and export aborts are
checked by rule, and after a datapath reset the counters are upper bounds.
The model's document describes the generator.

Replace ``sim`` with ``vsim`` to run the same test in Verilator.
``top_one_symbol_vl`` does so with the build settings of ``dv/verilator``,
and ``make coverage`` merges its line and branch coverage with that of the
unit tests that run under Verilator. Its build and run times are given in
the section on the Verilator build of the top testbench.

Testbench
~~~~~~~~~

The testbench is built from plain classes that talk through a mailbox, with
one task per device.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Part
     - Behaviour
   * - Radio model
     - Plays the port files, one line per port sample, on the sixteen ports
       at the case's cadence and never stalls. Each slot starts with
       ``slot_strobe`` and ``slot_number`` ``SLOT_START_DELAY`` cycles before
       its first sample. The case's port skew shifts a port's samples by the
       given number of cycles, and a line without a sample (a dead port)
       leaves TVALID low. Data and TUSER are random while TVALID is low.
   * - Sink
     - Records every layer beat with its cycle. Backpressure is none, random
       (TREADY high in a given percentage of cycles), one hold-off of N
       cycles that starts after beat B, or hold-offs started by triggers. A
       trigger names the symbol, PRB, subcarrier and backlog flag of a beat
       in TUSER (the slot too, if given), and its hold-off starts in the
       cycle in which that beat is presented, or a given number of cycles
       later. The sink prints the start and end of every hold-off.
   * - Host
     - AXI4-Lite master using the names of ``esm_regs_pkg``. It plays the
       case's register list, every write of which must return OKAY, checks
       the commit and reads the ID, status and counters. BREADY and RREADY
       follow a random wait of up to two cycles.
   * - Memory
     - AXI4 write-only slave with random AWREADY, WREADY and BVALID delays,
       reset with ``rst_n``. It checks INCR bursts of 32-byte beats inside a
       4 KB page and WLAST on the last beat.
   * - Scoreboard
     - Compares TDATA, TKEEP, TUSER and TLAST of every beat and the order of
       the packets with the expected beats, compares the counters, and
       measures the latency of every live RE.
   * - Watchdog
     - Fails the test after a number of cycles without a beat while beats
       are due. Cycles in which the sink holds off on purpose are not
       counted. The default is the longest gap between live symbols of the
       case plus the readout offset, the readout and 3,000 cycles.
   * - Checker
     - ``dv/checkers/esm_top_chk.sv``, bound to ``esm_top`` in every
       simulation (see below).

Plusargs
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Plusarg
     - Meaning
   * - ``+case=DIR``
     - folder written by ``run_case.py`` (required)
   * - ``+seed=N``
     - seed of the testbench's own random choices (default 1)
   * - ``+backpressure=MODE``
     - ``none`` (default), ``random:P``, ``holdoff:N:B`` or
       ``trigger:LIST``. ``LIST`` holds comma-separated triggers
       ``N@FIELDS``, a hold-off of N cycles at the beat that the
       dot-separated fields select: ``symS``, ``prbP`` and ``scC``
       (required), ``slotL``, ``backlog`` (a backlog beat, otherwise a live
       one) and ``afterD`` (start D cycles after the beat), for example
       ``256@sym11.prb12.sc11.after6``
   * - ``+watchdog=N``
     - cycles without a beat before the test fails
   * - ``+test=NAME``
     - ``normal`` (default), ``soft_reset`` or ``hard_reset``
   * - ``+reset_beat=B``, ``+reset_hold=N``
     - beat after which the sink stalls for a reset test (default the fifth
       beat of a packet in the middle of the first slot), and the cycles it
       stays stalled after the datapath reset request (default 300)
   * - ``+latency_limit=N``, ``+spread_limit=N``
     - fail when the latency or its spread exceeds N cycles
   * - ``+allow_drops``
     - accept live drops whatever the backpressure
   * - ``+bank_poll=N``
     - poll ``BANK_STATUS`` every N cycles while a retiring bank waits for
       its release (0 polls back to back), and commit the next descriptor as
       soon as it is released
   * - ``+reset_slot=I``, ``+reset_offset=N``
     - with ``+test=soft_reset``, request the datapath reset N cycles after
       the strobe of slot index I instead of stalling the sink, which also
       takes a case with a descriptor per slot
   * - ``+recommit``
     - after every later commit that passes, commit again and expect
       SLVERR, code 1 (BANK_BUSY) with ``COMMIT_FAILS`` bit 1 alone, and the
       shadow still committed
   * - ``+bank_probe``
     - write to the retiring bank and expect SLVERR with nothing changed,
       and fail if the bank is already writable at the first poll after a
       swap

What is checked
~~~~~~~~~~~~~~~

Beats are compared bit for bit. The specification leaves the order between
live and backlog packets free. When a case has packets of one of the two
streams only (``order_exact`` in the model's summary) and the sink applies
no backpressure, the packets must come in exactly the model's order.
Otherwise the live packets and the backlog packets must each come in the
model's order, and they may interleave at packet boundaries.

A single hold-off of up to 256 cycles, with TREADY high whenever a beat is
presented before and after it, must not drop anything. This is the skid
budget of the specification, and the 144-beat live queue holds the 11 PRBs
(132 beats) that the detection engine writes in 256 cycles. With a longer
hold-off, or with ``+allow_drops``, a live symbol may be cut. The beats that
came must then be the start of the symbol, a packet cut inside must end with
a null beat (TKEEP zero, TDATA zero, TLAST, dropped flag, slot, symbol and PRB
of the packet), and nothing more of the symbol may follow. ``LIVE_DROP`` must
equal the number of live symbols cut, and ``BACKLOG_DISCARD`` lies between
the model's count and the model's count plus the backlog symbols cut. Every
other counter must equal the model's.

``top_holdoff_phases`` checks the budget at its limit. Its case has 48 PRBs
of 8 layers and three data symbols ahead of the pilots, and the sink holds
off for exactly 256 cycles five times, each in a different live symbol, with
TREADY high in every other cycle. The hold-offs start at these points:

* the first beat of PRB 12 of symbol 7 and of PRB 0 of symbol 13;
* the beat of subcarrier 6 of PRB 12 of symbol 9;
* six cycles after the last beat of PRB 12 of symbol 11, in the gap before
  the next PRB;
* the second beat of PRB 10 of backlog symbol 2, the last backlog packet
  that the design sends before the first live PRB of symbol 5.

Every beat is compared with the model and ``LIVE_DROP`` must read zero. The
test fails if a trigger never matches, and a backlog trigger also fails
unless live beats follow the held packet without a pause. In ``make test
TESTS=^top_holdoff`` the sink took 252 to 264 beats back to back after each
live hold-off, which means that about 126 to 132 live beats had waited.
After the backlog hold-off it took 203 beats, 11 of them backlog. Fewer
live beats wait there, because the first live PRB of symbol 5 came 89 cycles
after the first beat of the held packet. The backlog packet was found from a
run, because the model's backlog schedule does not follow the backlog
credits. The same test run with
``LIVE_QUEUE_DEPTH`` set to 128 cut symbols 7, 11 and 13.

At the end of every test the host also checks that each STATUS bit is set
exactly when its counters are not zero, that ``irq`` follows STATUS under a
full and an empty mask, that one bank swap took place, that the SINR stream
sent nothing and that the AXI4 master wrote nothing, because no case yet has
expected SINR beats or enables export.

The latency of a live beat is its cycle minus ``T_s`` of its symbol, from the
timeline formula of the specification. The testbench reports the largest
latency, the latency of the last beat of every symbol, and the latency less
the beat's readout slot ``2k`` (``k`` the active subcarrier index). The limit
of ``+latency_limit`` applies to the largest latency, and that of
``+spread_limit`` to the spread of the latency less ``2k`` over every live RE
of the test.

The model writes ``expected_latency.txt`` into the case folder, one line per
live data symbol with beats: slot number, symbol, ``L_N`` of the slot's FFT
size from the specification's table and the window of the specification's
live latency (-16 to 15 cycles around ``T_s + L_N + 2k``). ``L_N`` is taken
from that table, not from the design's readout offsets. The testbench fails
when the file is missing or a line cannot be read.

In every test without layer-stream backpressure and without
``+allow_drops``, each live beat must leave inside its symbol's window, and a
live beat of a symbol without a line fails. In a reset test the rule holds
for the beats that leave before the reset sequence starts (the datapath reset
request, or the hard reset after the sink stall) and for every beat of the
slots kept after the reset. Beats of earlier slots that leave after that
point are cut by the reset and only reported. Tests with layer backpressure
only report the deviation (``RE latency less T_s + L_N + 2k``) and the beats
outside the window. Backlog beats are never held to it. The testbench reports
their latency from ``T_s`` and the number of backlog symbols. For each FFT
size the testbench reports the lowest and highest deviation of the beats held
and the number of beats only reported.

A probe of ``top_one_symbol`` with ``L_N`` raised by 12 cycles in the file
failed on 104 of its 624 beats. The rule applies by default to every
top-level test and random case. Every version 3 random case, those at 4096
points included, draws random backpressure on the layer stream, so those
cases report their deviation and are not held to the window.
``top_random_v3_4096_s9_ready`` runs a version 3 case at 4096 points with its
layer backpressure left out (the testbench takes the case's plusargs less
``+backpressure``), so that random masks and allocations at both sizes are
held to it.

Reset tests
~~~~~~~~~~~

Both reset tests run the two-slot case and stall the sink in the middle of
the first slot, five beats into a packet.

* The soft reset test writes ``DP_CTRL.REQUEST`` and keeps the sink stalled
  for 300 cycles. The datapath clear must last 16 cycles with no stream beat,
  and a pending beat must stay valid until the sink takes it. A packet cut by
  the reset may end with a flush null beat. In the first cycle after the
  clear the host reads ``DP_CTRL``, which must show DONE, and writes
  ``IRQ_MASK``, which must read back. ``DP_DONE`` must be set in STATUS, and
  every ``RESET_DISCARD`` counter must lie between the samples played from
  the request's response to the end of the clear (less two) and those played
  from the request to six cycles after the clear.
* The hard reset test holds ``rst_n`` low for 8 cycles. In the first cycle
  after it is released the host reads ID and writes ``IRQ_MASK``. Both must
  complete with OKAY, and ``BANK_STATUS``, ``STATUS``, ``TAG_ERR`` and
  ``MISALIGN`` of port 0 must read their reset values. The host then plays
  the register list again before the next slot strobe.

In both tests the beats of the first slot up to the reset must match the
model, and the second slot must match the model in full.

A version 3 random case may carry a datapath reset at a random point of a
slot, given to the testbench as ``+reset_slot`` and ``+reset_offset``. The
sink is not stalled, and the reset must end before the next strobe. The model
clears every factor for the slots after the reset, so a slot without an
occasion there counts its data symbols on ``NO_FACTOR``, and the output of
the later slots must match the model in full. Counters are bounded
by the model's values, except ``MISALIGN`` and ``RESET_DISCARD``, which the
reset changes.

A tag error needs a fault inside the design, so ``top_tag_error`` forces
one from the testbench. With ``+tag_fault_slice=N``, ``+tag_fault_symbol=S``,
``+tag_fault_re=K`` and ``+tag_fault_count=C`` the testbench watches the
scheduler's expected word at the combining network (``sch_cmb_valid``,
``sch_cmb_tag``) and, in every cycle that carries RE ``K`` to ``K + C - 1``
(``12 * PRB + subcarrier``) of symbol ``S`` of the first slot, live or
backlog, forces slice ``N``'s link tag to the complement of the expected tag.
The force is placed and released at the falling edge. Without these
plusargs the testbench forces nothing.

The case masks every antenna of slice 3 (antennas 12 to 15), so the slice
contributes zero and zeroing it changes no data. The test then expects:

* every layer beat bit-exact against the model, except that the faulted REs
  carry the incomplete flag (the testbench sets it in their expected TUSER
  and fails unless exactly ``C`` beats are concerned);
* the force placed on ``C`` RE issues in ``2C`` cycles, because an RE
  crosses the link in two parts;
* ``TAG_ERR`` equal to ``2C``, one per faulted cycle as the specification
  counts it, and every other counter as in the model;
* the ``TAG_ERR`` status bit set, ``irq`` high with only that bit unmasked
  and following the other bits with that bit masked, and the bit clear and
  ``irq`` low after software writes 1 to it.

The test runs with slice 3, symbol 5, ``K = 17`` and ``C = 3``, so
``TAG_ERR`` must read 6.

``top_tag_error_live`` faults a slice that carries data. Its case gives the
fault under the key ``tag_fault`` (slice 6, symbol 7, REs 20 to 27, across
the edge of PRBs 1 and 2, on the two-symbol occasion of ``top_two_symbol``
with another seed). The model zeroes the slice's lanes at the empty exponent
in both link words of those REs, as the combining network does, and solves
them against the unchanged factor, so their layers are the regularized
zero-forcing solution without the slice's matched-filter share. It sets the
incomplete flag on those REs, counts ``TAG_ERR`` as ``2C`` (16) and leaves
``INCOMPLETE`` alone, because the combining network counts only cleared ok
flags there. The model stops with an error when the faulted slice carries
no data in those REs, so the fault is never on a slice that contributes
zero. The model writes the fault to ``tag_fault.txt`` in the case folder,
and the testbench places it from there (plusargs and the file together
fail), checks that the model flagged exactly ``C`` beats, and compares every
beat, ``TAG_ERR`` included, with the model. The status bit and ``irq``
checks are those of ``top_tag_error``. A probe with the expected beats of
the same case without the fault (only the incomplete flags kept) failed on
the eight faulted beats.

``model_tag_fault`` (``dv/unit/model/check_tag_fault.py``) checks the model's
prediction on the same case. It runs the model with and without the fault
and requires the incomplete flags on exactly the faulted REs, ``TAG_ERR``
raised by ``2C``, ``INCOMPLETE`` unchanged, no other RE changed unless its
PRB exponent moved, and the change of every faulted RE within 1e-3 (relative
to its peak) of the float64 solve ``A^-1 b`` of the slice's matched-filter
share ``b``, with ``A = L D L^H`` of the unchanged quantized factor. The worst
of the eight REs was 1.7e-4.

Top-level checker
~~~~~~~~~~~~~~~~~

``esm_top_chk`` checks these rules with concurrent assertions at the ports of
``esm_top``:

* no READY or VALID output is high while ``rst_n`` is low and for the two
  cycles after its release, and none is unknown after that;
* the layer and SINR streams hold TVALID and the beat until TREADY;
* no stream beat is presented while ``reg_dp_clear`` is high;
* AXI4-Lite requests hold until accepted, responses hold until taken and
  come only for an accepted request;
* AXI4 write requests and data hold until accepted, bursts are INCR inside a
  4 KB page, and WLAST marks the last beat of a burst whose address came
  first;
* every layer beat has whole four-byte TKEEP groups, a packet carries one
  PRB with one TKEEP and one exponent, subcarriers run 0 to 11 with TLAST on
  11, a null beat closes an open packet of the same PRB, and within a symbol
  every PRB leaves at most once and in increasing order.

That every configured RE leaves is checked by the scoreboard, which knows
the expected beats.

Tests
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 26 48

   * - Test
     - Case
     - Settings
   * - ``top_one_symbol``
     - ``top_one_symbol``
     - one-symbol occasion, 8 layers
   * - ``top_two_symbol``
     - ``top_two_symbol``
     - two-symbol occasion with time codes, 16 layers
   * - ``top_pre_pilot3``
     - ``top_pre_pilot3``
     - three data symbols before the occasion, backlog drain
   * - ``top_mask_changes``
     - ``top_mask_changes``
     - masks of 1 to 16 layers and an empty PRB
   * - ``top_alloc_edge``
     - ``top_alloc_edge``
     - allocation boundary inside a mask
   * - ``top_masked_antenna``
     - ``top_masked_antenna``
     - dead antenna masked out
   * - ``top_dead_port``
     - ``top_dead_port``
     - port 5 without samples
   * - ``top_tag_error``
     - ``top_tag_error``
     - antennas 12 to 15 masked, tag of slice 3 forced on three REs
   * - ``top_tag_error_live``
     - ``top_tag_error_live``
     - tag of slice 6, whose antennas are live, forced on eight REs of a live
       symbol, data and ``TAG_ERR`` from the model
   * - ``top_drop_data_symbol``
     - ``top_drop_data_symbol``
     - port 9 stops at symbol 6
   * - ``top_identical_users``
     - ``top_identical_users``
     - two identical users, floored pivots
   * - ``top_cond1000``
     - ``top_cond1000``
     - Gram condition number 1,000
   * - ``top_comb2_override``
     - ``top_comb2_override``
     - comb 2, noise override
   * - ``top_two_slots``
     - ``top_two_slots``
     - two slots of two occasions
   * - ``top_random_ready``
     - ``top_mask_changes``
     - TREADY high in 70% of cycles
   * - ``top_holdoff_budget``
     - ``top_mask_changes``
     - hold-off of 200 cycles, no drop allowed
   * - ``top_holdoff_drop``
     - ``top_mask_changes``
     - hold-off of 6,000 cycles, past the budget
   * - ``top_holdoff_backlog``
     - ``top_pre_pilot3``
     - hold-off of 10,000 cycles from the first beat, during the backlog
       drain
   * - ``top_holdoff_phases``
     - ``top_holdoff_phases``
     - five hold-offs of exactly 256 cycles at set beats, no drop allowed
   * - ``top_soft_reset``
     - ``top_two_slots``
     - datapath reset with the sink stalled
   * - ``top_hard_reset``
     - ``top_two_slots``
     - hard reset with the sink stalled
   * - ``top_port_skew``
     - ``top_port_skew``
     - ports leading and lagging by 40, 64, 70 and 90 cycles
   * - ``top_cadence2``
     - ``top_cadence2``
     - 2048 points at cadence 2
   * - ``top_cadence4``
     - ``top_cadence4``
     - 1024 points at cadence 4, two-symbol occasion
   * - ``top_base_build``
     - ``top_two_symbol``
     - base build, without the options
   * - ``top_full_4096``
     - ``top_full_4096``
     - 4096 points, 273 PRBs, 16 layers, latency limit 17,700 and spread
       limit 32 cycles
   * - ``top_slot_4096c1_1024c4``
     - ``slot_change_4096c1_1024c4``
     - 4096 points at cadence 1, then 1024 points at cadence 4 committed
       during the first slot, back-to-back strobes
   * - ``top_slot_1024c4_4096c1``
     - ``slot_change_1024c4_4096c1``
     - 1024 points at cadence 4, 4096 at cadence 1, 1024 at cadence 4, the
       third descriptor written after the release of the first slot's bank
   * - ``top_slot_1024c2_edge``
     - ``slot_change_4096c1_1024c2_edge``
     - 4096 points at cadence 1, then 1024 points at cadence 2 with a CP of
       528 in symbol 0 (drain condition passes by one cycle), ports leading
       and lagging by 64 cycles
   * - ``top_slot_1024c1_rejected``
     - ``slot_change_4096c1_1024c1_rejected``
     - 1024 points at cadence 1 after 4096 points: SLVERR, code 15, codes 15
       and 16 in ``COMMIT_FAILS``, the second slot runs on the old
       descriptor
   * - ``top_slot_1024c2_rejected``
     - ``slot_change_4096c1_1024c2_short``
     - as ``top_slot_1024c2_edge`` with a CP of 527 (drain condition fails
       by seven cycles): SLVERR, code 15 alone, the old descriptor carries on
   * - ``top_cal_run``
     - ``cal_run``
     - calibration run of 4 groups, 3 subbands, 3 sweeps, reference antenna
       5, the I and Q words of every correction, valid bits, flags,
       saturation, status and the unused words of the window read back
   * - ``top_cal_dead_antenna``
     - ``cal_dead_antenna``
     - masked antenna excluded from the sums, the start and the sweeps, and
       flagged
   * - ``top_cal_missed_symbol``
     - ``cal_missed_symbol``
     - a port misses a calibration symbol, its (group, slice) pairs invalid and reported
   * - ``top_cal_export``
     - ``cal_export``
     - occasion exported before and after a solve, each with one correction
       buffer, int20 corrections applied with a headroom of 5
   * - ``top_cal_export_overlap``
     - ``cal_export_overlap``
     - two occasions per slot, exported back to back, so that each solve
       (one sweep) finishes while the second export of 85 PRBs holds the
       other buffer
   * - ``top_cal_eight_subbands``
     - ``cal_eight_subbands``
     - eight subbands, 32 readback words per slice
   * - ``top_cal_chains``
     - ``cal_chains``
     - chains over +-6 dB on both directions of every antenna, the
       reference's included, reference 9 outside group 0, antenna 13 masked,
       the default sweeps (``D_CAL`` sweeps field 0)
   * - ``top_cal_saturated``
     - ``cal_saturated``
     - chains over +-14 dB, so that corrections beyond 32 saturate:
       ``CAL_SATURATED0``, ``CAL_SATURATED1`` and ``CNT_CAL_SAT``
   * - ``top_cal_skip``
     - ``cal_skip``
     - runs of two groups, eight subbands and 5 sweeps. The second run
       completes while the first solve sweeps, and its solve starts at
       position 2, so the symbols up to the next position 0 are skipped:
       ``CNT_CAL_SKIP``, ``CAL_STATUS.SKIPPED`` and the position of the
       third run, which is left open
   * - ``top_cal_wait_run``
     - ``cal_wait_run``
     - as ``top_cal_skip`` without a symbol inside the wait: the next run's
       first symbol comes after the waiting solve started and is accumulated
       normally, nothing is skipped
   * - ``top_cal_position``
     - ``cal_position``
     - as ``top_cal_skip`` over five slots with 4 sweeps: a run completes
       while a solve sweeps and waits, the next run is requested while
       that solve waits, starts at position 2 and is skipped up to position
       0, and the run after the skip completes, so its corrections show the
       group order. In that run the host writes 3 to ``CAL_EVENTS`` between
       two symbols, which clears ``SOLVED`` and ``SKIPPED`` and leaves the
       run going. A second skip sets ``SKIPPED`` again and ends the case at
       position 5
   * - ``top_cal_no_anchor``
     - ``cal_no_anchor``
     - four groups with reference 20, whose group does not transmit: the
       solve fails, ``CAL_STATUS.NO_ANCHOR``, every antenna flagged, the
       corrections stay at 1.0 and ``CAL_DONE`` does not count
   * - ``top_cal_fields``
     - ``cal_fields``
     - three runs whose slots carry other references, masks, sweeps,
       ``S`` and ``SB_PRBS``, each run's symbols arriving while the solve
       before it runs, so every solve must keep the fields it copied
   * - ``top_cal_rewrite``
     - ``cal_rewrite``
     - runs of two groups, two subbands and 2 sweeps, and the host changes
       ``CAL_CTRL`` twice in the middle of a run: between symbols at
       position 4 of the second run it writes ``GROUPS`` 3 and then 2
       again, and while symbol 6 of the third slot is in flight at position
       4 of the fourth run it clears ``ENABLE`` and sets it again before the
       next symbol. After each write the testbench reads ``CAL_CTRL``
       (``SOLVED`` kept), ``CAL_EVENTS``, ``CAL_STATUS`` (position 0), the
       calibration counters, the ``CAL_DONE`` status bit with ``irq`` under
       its mask and the corrections of antennas 0 to 7, which the last solve
       made. Each abandoned run is followed by a run armed at the next
       symbol, whose solve replaces the corrections, and the radio starts
       its group cycle again at that symbol. The final reads show
       ``SOLVED`` set and position 2
   * - ``top_cal_ack``
     - ``cal_ack``
     - two runs of two groups, one subband and 1 sweep, 4 PRBs. In the
       second run the host writes ``CAL_CTRL`` with the value it reads
       (``ENABLE``, ``GROUPS`` 2 and ``SOLVED``) while symbol 2 is in
       flight, and writes 1 to ``CAL_EVENTS`` between symbols 4 and 5. The
       reads after the writes show ``SOLVED`` kept and then cleared, and
       the run goes on: its solve sets ``SOLVED`` again and every
       correction must equal the model's
   * - ``top_cal_silent_ref``
     - ``cal_silent_ref``
     - antenna 6 dead and not masked, two runs of two groups. The first,
       with reference 1, completes. The second slot's descriptor makes
       antenna 6 the reference, whose pairs with antennas 0 to 3 are valid
       but carry nothing, so the solve fails with ``CAL_STATUS.SILENT_REF``,
       every antenna flagged and the first solve's corrections kept
   * - ``top_export_occasions``
     - ``export_occasions``
     - several occasions, region ring wrapping, image and exponent entries
   * - ``top_export_errors``
     - ``export_occasions``
     - memory backpressure on every channel and SLVERR responses, EXPORT_ERR
   * - ``top_soft_reset_export``
     - ``export_occasions``
     - datapath reset with a burst in flight and WREADY low 80% of the time
   * - ``top_hard_reset_export``
     - ``export_occasions``
     - hard reset during an export
   * - ``top_sinr_one_symbol``
     - ``sinr_one_symbol``
     - SINR beats of a one-symbol occasion
   * - ``top_sinr_two_symbol``
     - ``sinr_two_symbol``
     - SINR beats of a two-symbol occasion, 16 layers
   * - ``top_sinr_mask_changes``
     - ``sinr_mask_changes``
     - masks of 1 to 16 layers and an empty PRB
   * - ``top_sinr_identical_users``
     - ``sinr_identical_users``
     - floored pivots flagged on the SINR stream
   * - ``top_sinr_cond1000``
     - ``sinr_cond1000``
     - condition number 1,000
   * - ``top_sinr_dead_port``
     - ``sinr_dead_port``
     - a dead port
   * - ``top_sinr_masked_antenna``
     - ``sinr_masked_antenna``
     - a masked antenna
   * - ``top_sinr_last_prb_empty``
     - ``sinr_last_prb_empty``
     - last PRB without layers, the packet closed by a null beat
   * - ``top_sinr_random_ready``
     - ``sinr_mask_changes``
     - SINR TREADY high 30% and layer TREADY 70% of the time
   * - ``top_sinr_holdoff_drop``
     - ``sinr_two_slots``
     - SINR hold-off of 70,000 cycles past the bank reuse: a cut occasion closed by a null beat, SINR_DROP, recovery
   * - ``top_soft_reset_sinr``
     - ``sinr_two_slots``
     - datapath reset with the SINR stream stalled
   * - ``top_base_options``
     - ``export_occasions``
     - base build: option streams idle, option registers and window zero
   * - ``top_random_s1`` to ``s4``, ``s12``
     - generated
     - random slots from the seed, random sink backpressure; s12 keeps the active descriptor
   * - ``top_random_v2_s21`` to ``s23``
     - generated, version 2
     - random sizes and cadences with legal transitions, dead ports, ports
       that stop inside a symbol, slots without an occasion, random sink
       backpressure
   * - ``top_random_v2_2048_s40``
     - generated, version 2
     - as above with a 2048-point slot after a 1024-point slot and a dead port
   * - ``top_random_v2_cal_s51``
     - generated, version 2
     - random slots with calibration symbols and runs, calibration reads
       compared with the model
   * - ``top_random_v3_s10``, ``s16``
     - generated, version 3
     - a refused commit (code 13 in s10, code 8 in s16), early strobes,
       port skew, port gaps, SINR and export under random backpressure on all
       three ports; s10 also has a port skewed past the window and a slot
       without an occasion, s16 a datapath reset in its second slot
   * - ``top_random_v3_c4_s1``
     - generated, version 3
     - as above with a cadence-4 slot, a refused commit of a slot without an
       occasion whose mask differs (code 19) and a datapath reset
   * - ``top_random_v3_c4_s5``
     - generated, version 3
     - a cadence-4 slot after two slots at cadence 1, a port skewed 70
       cycles late and an early strobe in the cadence-4 slot
   * - ``top_random_v3_4096_s7``
     - generated, version 3
     - as above ending with a 4096-point slot of 20 PRBs, a port skewed 72
       cycles early and a datapath reset
   * - ``top_random_v3_4096_s9_ready``
     - generated, version 3
     - two 1024-point slots and a 4096-point slot of 24 PRBs without a
       datapath reset, the case's SINR and memory backpressure, and the
       layer backpressure of the case left out, so every live beat is held
       to the latency window
   * - ``top_mask_rule``
     - ``mask_rule``
     - a slot without an occasion whose PRB 2 mask differs is refused with
       code 19 and the active descriptor carries on, then a slot without an
       occasion with the same masks but other boundaries, gains and antenna
       mask is accepted and detected against the factor of the slot before
   * - ``top_base_cal_fields``
     - ``cal_fields_base``
     - base build: a descriptor with a masked reference antenna and zero
       calibration subbands is accepted
   * - ``top_full_cal_fields``
     - ``cal_fields_base``
     - full build: the same descriptor is refused with code 14 and
       ``COMMIT_FAILS`` bits 14 and 17
   * - ``top_backlog_discard``
     - ``backlog_discard``
     - two slots of three pre-pilot data symbols under a sink hold-off of
       70,000 cycles from the first beat: the second slot's pre-pilot
       symbols take the regions of the first slot's undrained backlog, which
       is discarded and counted
   * - ``top_backlog_refill``
     - ``backlog_refill``
     - two slots of three pre-pilot data symbols and an occasion in the
       last symbol, 85 PRBs of which ten carry layers, CP 0 of 67 samples,
       no backpressure: the second slot's first symbol refills region 0
       after PRBs 0 to 80 of the first slot's symbol 0 were launched, so
       PRBs 78 to 80 leave and 81, 82 and 84 never do, and
       ``BACKLOG_DISCARD`` reads 1, all from the model
   * - ``top_no_factor_reset``
     - ``no_factor_reset``
     - a datapath reset 35,000 cycles after the first strobe, when the
       first slot's output has left, clears the factor valid bits. The
       second slot has no occasion and three data symbols, which must be
       dropped without a beat and count 3 on ``NO_FACTOR``, compared
       exactly with ``+exact_counters=NO_FACTOR`` although the other
       counters of a reset test are only bounded. The third slot brings
       an occasion again and is detected in full
   * - ``top_commit_codes``
     - ``commit_codes``
     - a sequence of refused commits with codes 2 to 7, 9 to 12 and 16 to
       18, each slot playing the active descriptor, and with ``+recommit`` a
       second commit of the accepted descriptor refused with code 1
   * - ``top_bank_backlog_drain``
     - ``bank_backlog_drain``
     - five slots whose backlog drains into the next slot, a descriptor
       committed on every slot as soon as the retiring bank is released,
       with ``+bank_probe``
   * - ``top_gap_size_change``
     - ``gap_size_change``
     - a port silent for a whole 2048-point slot after a 1024-point slot,
       one MISALIGN count
   * - ``top_gap_body_stop``
     - ``gap_body_stop``
     - a port stops inside a data symbol body and resumes later
   * - ``top_gap_pilot_stop``
     - ``gap_pilot_stop``
     - a port stops inside a pilot symbol, zero-forcing over the other slices
   * - ``top_gap_lag_short``
     - ``gap_lag_short``
     - a lagging port cut at its deadline
   * - ``top_gap_stop_end``
     - ``gap_stop_end``
     - a port stops in the last symbol, one MISALIGN per missing symbol
   * - ``tb_top_selftest``
     - none
     - the option checks of the testbench fed made-up beats and bursts, each fault must be reported
   * - ``tb_expect_missing``
     - ``top_one_symbol``
     - a test whose expected file is missing must fail

The version 3 seeds are the longest random tests. On the shared machine, at a
load average near 40 on 8 cores, ``make test TESTS=top_random_v3 JOBS=2``
took 404 s for s16, 456 s for s10,
694 s for c4_s1 and 779 s for 4096_s7. At a load average near 25, c4_s5 took 168 s and ``top_commit_codes`` 257 s.

Formal proofs
-------------

The formal proofs run in SymbiYosys on the unmodified RTL of the scheduler,
the register file and the SINR unit's reader, at small sizes. Each proof has its own folder in
``dv/formal`` with an ``.sby`` file and a harness that drives the unit, states
its environment as assumptions and checks the property with immediate
assertions. Run them all with ``make formal``, or a subset with a regular
expression, for example ``make formal PROOFS=regs``. The target prints one line
per proof and fails unless every proof passes, so a failed assertion, an
undecided induction, an unreached cover and a crash all count as failures.
Logs and traces are written to ``build/formal``.

Every property is also a concurrent assertion in the bound checker of its
unit, so every simulation that contains the unit checks it. The checker
``esm_sched_backlog_chk`` in ``dv/checkers/esm_sched_chk.sv`` follows every RE
of the three RE buffer regions on ``sch_re_*`` and ``evt_backlog_discard``,
and ``esm_regs_bank_chk`` in ``dv/checkers/esm_regs_chk.sv`` follows the bank
states from the AXI4-Lite write responses, ``slot_strobe`` and the release
inputs. ``esm_mask_chk``, bound to ``esm_top``, asserts that every data RE
that reaches the detection engine with a factor carries the factor's layer
mask in the PRB table entry of its own descriptor bank, and reports how many
REs it compared. The PRB table comparison of code 19 has no proof, because the proof
treats the table RAM data as free. ``esm_regs_compare_chk`` in the same file
keeps the layer masks of both banks as written and asserts that the flag of
every written entry, and every flag at every commit point, equals the
inequality of the two masks.

.. list-table::
   :header-rows: 1
   :widths: 15 45 24 16

   * - Proof
     - Property
     - Size and environment
     - Method and result
   * - ``backlog_prove``
     - In ``esm_sched_backlog``, every PRB of a region fill is offered once as
       the backlog candidate, in PRB order, oldest region first, only after
       the region's occasion has armed it, and with the symbol, slot, banks,
       first bin and comb of its fill. Unreleased PRBs are lost only when the
       region is filled again or when the next occasion of the same ``hbank``
       starts, and every lost symbol gives exactly one
       ``evt_backlog_discard`` pulse within five cycles. No other pulse occurs.
     - Three regions of up to 16 PRBs at full field widths. Fills and
       occasions one PRB period apart, a take only with ``cand_ok``.
     - Unbounded (abc pdr), pass
   * - ``issue_prove``
     - In ``esm_sched_issue``, every launched PRB issues its 12 REs in
       subcarrier order, the first 24 cycles after the launch cycle and then
       one every second cycle, with the tag and RE control of the scheduler
       document. The pilot RAM is read two cycles ahead for pilot and
       calibration REs. Nothing else is issued.
     - Full field widths, launches at least 24 cycles apart.
     - Unbounded (k-induction, depth 50), pass
   * - ``launch_prove``
     - In ``esm_sched_launch`` with its record queue, every readout record
       launches PRBs 0 to ``n_PRB - 1`` from its start, one every 24 cycles,
       and no record passes its start unlaunched. A backlog launch takes the
       candidate, only with ``cand_ok``. No two launches are closer than 24
       cycles. Every launch reads the PRB table in the next cycle and reaches
       the issue stage one cycle later with its own fields.
     - 8-bit time base, records 72 to 127 cycles ahead of their start,
       readouts of one to three PRBs that do not overlap, no push to a full
       queue.
     - Unbounded (k-induction, depth 2, with the invariants in the harness),
       pass
   * - ``regs_prove``
     - In ``esm_regs``, ``reg_active_bank`` changes and ``reg_swap`` pulses
       only in the cycle after a cycle with ``slot_strobe``. The bank that
       becomes active was committed, or its commit passed in the strobe
       cycle. A descriptor bank and its table RAMs are written only while
       the bank is the writable shadow, never while it is committed, active
       or retiring.
     - The whole register file with any AXI4-Lite traffic. The table RAMs,
       the commit checks and the PRB table comparison are replaced by free
       values.
     - Unbounded (abc pdr), pass
   * - ``regs_desc``
     - In ``esm_regs_desc``, a descriptor bit changes only in the cycle after
       a write enable.
     - One arbitrary bit of the bank.
     - Unbounded (k-induction, depth 2), pass
   * - ``comb``
     - Combining network tag order (see its ``.sby`` file).
     - Four slices.
     - Unbounded (k-induction, depth 24), pass
   * - ``sinr_order_prove``
     - In ``esm_sinr``, a factor read request asks for the word after the
       request of the cycle before if that was granted (word 0 after word
       13), for the same word if it was not, or for word 0 in the cycle after
       ``ldl_ready_start``. This is the order for which the factor RAM sets
       its grant a cycle ahead.
     - Three engines. The engines, the code conversion and the beat queue
       are replaced by free values, and every input is free.
     - Unbounded (abc pdr), pass
   * - ``*_cover``
     - A full release of a 16-PRB region, both kinds of discard and a
       datapath clear with work pending; back-to-back issue and a pilot read
       of RE 3,275; a full three-PRB window and a backlog launch with a
       record queued; both releases of a retiring bank, swaps from a
       committed shadow and during a commit, descriptor and table writes;
       a checked SINR request after a grant and after a held request, and
       the grant of a PRB's last word.
     - As the proofs.
     - Bounded covers of depth 100, 80, 130, 60, 10 and 40, all reached

The results are those of ``make formal``, which ran the eleven proofs in
5 minutes 44 seconds on eight cores. The SINR word order proof and its cover
were added later and ran alone (``make formal PROOFS=sinr_order``) in under
10 seconds each.

``issue_prove`` is the longest proof, and it keeps ``smtbmc bitwuzla``
because no other engine was faster. Its base case, a bounded check of 50
steps, takes most of the time, and the induction step about 20 s. On one
core (``taskset -c 1 python3 dv/formal/run_proofs -j 1 --proofs
'^issue_prove$'``) the proof passed in 221 s. The same ``.sby`` file with
only the engine line changed (``taskset -c N sby -f issue.sby prove``)
gave the following. The two runs that were stopped had already taken longer
than the bitwuzla proof.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Engine
     - Result on one core
   * - ``smtbmc yices``
     - pass, depth 50, in 351 s
   * - ``smtbmc boolector``
     - stopped after 220 s at step 34 of the base case
   * - ``abc pdr``
     - stopped after 876 s (430 s of CPU time on a shared core), undecided

The RE buffer property is proved in three parts that meet at the
interfaces of the sub-modules. The launch proof gives the assumptions of the
other two (launches 24 cycles apart, one kind of launch per cycle, a take only
with ``cand_ok``), the backlog proof shows that each PRB written into a region
is offered exactly once or counted as discarded, and the issue proof shows
that each launched PRB becomes its 12 REs. You should know the limits of this
argument:

* The three parts are not checked as one model. A harness with the launch,
  backlog and issue stages together did not close with abc pdr within 40
  minutes and is not kept.
* The harnesses replace the timeline with records that keep its guarantees,
  so the proofs say nothing about the timeline itself. Records start 72 to
  127 cycles after they are queued, where the timeline gives at least
  ``R_N`` (2,256) cycles, and the time base is 8 bits wide. The launch
  harness takes the start of each readout from the stage's own queue head
  and checks separately that no record passes its start.
* The sizes are smaller than the design's: 16 PRBs per region in the
  backlog proof and three per readout in the launch proof.
* The proofs are safety properties. That a pending region is eventually
  released depends on the LDL^H ready count and the backlog credits and is
  not proved. The simulation checker covers it only as far as the tests
  drain their regions.
* The register file proof treats the commit checks and the table RAM data
  as free, so it holds for any check outcome but says nothing about the
  checks themselves. The reference bank state enters ``COMMITTED`` at the
  OKAY response of the commit write, so a swap while that write is open is
  accepted if the response is OKAY.

Run time in CI
--------------

``bash .ci/run`` starts ``make lint elab`` in the background and runs the
tests, the proofs and the planted faults from one job pool
(``make test CHECKS=formal,mutants``). ``make test`` runs as many jobs at a
time as ``nproc`` reports. The coverage step then merges the files that the
Verilator tests wrote in the same run (``make coverage COVERAGE_REUSE=1``)
and builds nothing again.

``dv/run_tests`` starts the longest jobs first, so that the pool does not
end on one long job while the other cores wait. The order comes from
``dv/job_times.tsv``, which holds the seconds that each job took when it
last passed. A job that the table does not name is placed as if it took the
median time of the table. New jobs are mostly short unit tests, and a long
one placed there still starts in the first half of the run. With
``--list-order``, or without the table, the jobs start in the order of
``dv/tests.list``, where the ``@formal`` and ``@mutants`` lines mark where
the proofs and the planted faults join the queue.

The table is generated, so it should not be edited by hand. You can write
it from the output of a run, or merge the jobs that passed in a run of your
own into it::

   python3 dv/run_tests --record-times dv/job_times.tsv --from-log build/ci_test.log
   python3 dv/run_tests --tests '^top_' --record-times dv/job_times.tsv

The committed table was written from the output of the CI run of commit
``6d921f9`` on 2 cores (``taskset -c 0,1 bash .ci/run``), two jobs at a
time.

That run took 79 minutes, with 4,745 s in the job pool and 158 minutes of
job time. The run of ``260aafa`` took 70 minutes, 4,207 s and 140 minutes
on the same machine kind. The three jobs added since then
(``top_holdoff_phases``, ``top_cal_busy`` and ``det_budget_s4``) account
for 97 s of job time. The rest of the difference lies in jobs whose sources
did not change, among them ``proof_issue_prove`` (451 s against 321 s) and
the planted faults, so the same jobs ran about 12% slower in this run.
Both runs stay under the 90 minutes set for 2 cores.

A top-level simulation prints ``tb_top: cycle N`` every 20,000 cycles and
flushes the line at once (``+progress=N`` sets another interval, and 0
turns the line off). ``dv/run_tests`` reads the log of every job while the
job runs. A job whose printed cycle count has not changed for
``--stall-seconds`` (300 s by default, 0 turns the check off) is stopped and
reported as stalled, with the last cycle it printed. A slow simulation still
moves its count, so it is never stopped for being slow. The stall clock
starts at the first count, so the model run and the compile before it are
bounded only by the time-out of 3,600 s per job. Jobs that print no cycle
count (unit tests, model checks, proofs and planted faults) are judged by
that time-out alone, because a proof or a Verilator build can be silent for
minutes without being stuck.

A stalled job is run once more, with ``SIM_CACHE`` set empty, so that the
simulator compiles an image for that run alone and neither reads nor writes
``build/sim_cache``. The log of the first attempt is kept as
``build/test/NAME.stall.log``. The result line of the job notes the stall,
and the line ``Run again:`` just before the closing line names every job
that was run again, the cycle of its stall and the kept log. A second stall
fails the job. A watchdog, a failed check, a crash or a time-out fails the
job at once and is never run again. A zero-time loop in the testbench or in
the design stalls the same way on every attempt, so it still fails.

One stall was seen so far. In a clean CI run on 8 cores,
``top_soft_reset_export`` printed the strobe of slot 7 (cycle 63,485) within
a minute of its start and then nothing for 25 minutes at full CPU, while
alone it passes in 31 s. Its cause was not found. What was checked:

* No ``forever`` or ``while`` loop of ``dv/tb`` can run without time
  passing. Each waits for a clock edge or a mailbox, or ends after a
  bounded count. The test draws all its stimulus from its seed, it passed
  in every run listed below, and the logs of the 34 runs that were compared
  are the same line for line.
* The simulator buffers its output when it writes to a pipe, so the last
  line in the log of a stopped run can lie well before the cycle where the
  run stopped. The progress line is flushed for that reason.
* The simulator writes the shared image to a temporary file and links it
  into place, and at the end of every run it writes a second file beside
  the image in the same way. Each file is replaced whole, but the pair is
  not locked. Runs that start together on an empty cache compile an image
  each, and after four of them the folder held an image from one compile
  and the second file from another. Runs started on such a pair passed.
  The rerun after a stall compiles its own image to keep this out of the
  second attempt.
* The simulator starts one thread for every core it may run on, so eight
  jobs on 8 cores run 64 simulator threads.
* The stall did not come back in 79 runs of the test, alone and with 4 to
  8 copies at once on 2 or 3 cores, with an empty and a filled cache, with
  busy loops on the same cores and with the simulations stopped and resumed
  at random, nor in the CI run of commit ``ba465b3``, where the test passed
  in 116.5 s. Those runs were held to 2 or 3 cores, so each simulation had
  2 or 3 threads instead of 8, although eight copies on 3 cores gave
  8 threads a core, as a CI run does.

Three things keep a top-level test short:

* The simulator compiles the top testbench once per build and keeps the
  image in ``build/sim_cache`` (``SIM_CACHE``). The top-level lines leave
  ``SEED`` at its default and pass their seed as ``+seed``, so that the
  image is shared. A test that starts from a random state has an image of
  its own.
* ``dv/model/run_case.py`` runs the model of a case once and keeps its
  files in ``build/model_cache``, keyed by the case, the options and the
  model's sources, so that the other tests of the same case copy them. The
  model of a CI case takes 1.5 to 3.6 s, so this saves little.
  ``random_case.py run`` does not use the cache, because it patches the
  stimulus for the port gaps of its case.
* The model keeps its linear algebra on one thread
  (``OPENBLAS_NUM_THREADS=1``), so that parallel tests do not compete for
  cores.

The long top-level tests were examined for a shorter form that keeps
their rows, and none was shortened. The top-level tests play about 16.0
million cycles (counted from the slot lengths of their cases).
``top_commit_codes`` needs a slot for each of its 13 refused commits, for
the accepted commit that ``+recommit`` repeats and for the first slot, and
its slots are already 1024 points at cadence 1. A refused size change such
as the one of ``top_slot_1024c1_rejected`` still plays the active
4096-point descriptor, and the other ``top_slot_`` tests need both sizes and
cadences of their transition, as do ``top_gap_size_change``,
``top_mask_rule``, ``top_no_factor_reset`` and the reset and backlog tests of
two slots. Shorter forms of eight other tests were run and passed: three
slots instead of five for ``top_bank_backlog_drain``, one slot with a run of
3 groups instead of two slots with 4 for ``top_cal_dead_antenna``,
``top_cal_missed_symbol`` and ``top_cal_saturated``, and smaller generator
budgets for ``top_random_v2_2048_s40``, ``top_random_v2_cal_s51``,
``top_random_v3_s10`` and ``top_random_v3_s16``. Together they would have
saved 614,400 cycles, under 4% of the suite, while dropping the cadence-2
slot of four random seeds, four transmitting antennas of each calibration
test and two retiring-bank probes, so they were not kept. A one-slot
export case is refused at commit (at most two occasions in a slot), so the
export tests keep their two slots, and ``top_cal_chains`` needs about 50,000
cycles after its run for the solve.

No test was merged into another. The tests that share a case or a
testbench were compared and each checks something that the others do not:

* Each ``_vl`` test runs a unit test or ``top_one_symbol`` under Verilator,
  with another seed where it is a unit test. Verilator is the only simulator
  that counts line and branch coverage, and the simulator runs are the
  four-state runs, so both are kept.
* The top-level tests that play the same case differ in what they do to
  it: a datapath or hard reset at a set point, hold-off or random
  backpressure on the layer stream, backpressure on the AXI4 memory, the
  base build, or a random initial state. Each of these checks an outcome
  (drops, counters, closing beats, reset values) that the plain run of the
  case does not reach.
* The nine ``model_accuracy_`` tests are one condition each (channel kind
  and SNR) of the accuracy target. Each runs in about 2 s, and keeping them
  apart reports the failing condition by name.

The unit tests that run the same testbench under Verilator with the same
options (three of ``tb_esm_cal``, two each of ``tb_esm_fft``,
``tb_esm_export``, ``tb_esm_mf`` and ``tb_esm_sched``) share one build in
``build/vsim_cache``, made under a lock by the first of them. Verilator
skips the build for the others, because its sources and outputs are
unchanged. The top testbench keeps its build in the test's own folder,
because its hierarchical build has a launcher of its own.

Earlier CI runs
~~~~~~~~~~~~~~~

All but the last of these runs were made before the proof of ``M39`` moved
to the Yosys equivalence passes, the jobs were ordered by their times and
the Verilator builds were shared. Each ran from a fresh clone with
``CI=true`` and an empty ``HOME``. They ran 222 tests (226 from ``eaa69d7``
on, 232 from ``8e58efd`` on), 13 proofs and 44 planted faults (45 from
``8e58efd`` on, and 2 waived) and passed coverage, except the run of
``8e58efd``, which did not finish.

.. list-table::
   :header-rows: 1
   :widths: 30 15 20 35

   * - Cores
     - Run time
     - Longest job
     - Commit
   * - 8 (``bash .ci/run`` on an otherwise idle machine)
     - 23 minutes
     - ``top_one_symbol_vl``, 418 s
     - ``12121a9``. Its coverage step stopped on a fault of the coverage
       script, fixed in ``6605981``, and passed in 1 s when run again on the
       same build folder
   * - 8 (``bash .ci/run``, with gate-level runs on four of the cores for
       most of the run)
     - 33 minutes
     - ``top_one_symbol_vl``, 480 s
     - ``eaa69d7``
   * - 2 (``taskset -c 0,1 bash .ci/run``, with layouts on the other cores
       for most of the run)
     - 84 minutes
     - ``top_one_symbol_vl``, 497 s
     - ``6605981``
   * - 2 (``taskset -c 0,1 bash .ci/run``, with synthesis, layout and
       gate-level runs on the other six cores for its first 70 minutes)
     - not finished: 243 of its 290 jobs passed in 101 minutes, none
       failed, and it was stopped there. The 47 jobs left then passed on
       ``5f7dec6`` (``make test`` of their names, eight at a time)
     - ``top_one_symbol_vl``, 810 s
     - ``8e58efd``
   * - 8 (``bash .ci/run``, with synthesis and layout runs on the machine)
     - 31 minutes, every job passed
     - ``mutant_M39``, 829 s
     - ``ba465b3``
   * - 2 (``taskset -c 0,1 bash .ci/run`` on an otherwise idle machine)
     - 70 minutes, 4,207 s in the job pool, every job passed
     - ``top_one_symbol_vl``, 492 s
     - ``260aafa``
   * - 8 (``bash .ci/run`` on an otherwise idle machine)
     - 19 minutes, 1,143 s in the job pool, every job passed
     - not recorded
     - ``b64a4db``
