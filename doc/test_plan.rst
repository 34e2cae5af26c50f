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
       including the transition check, same-cycle strobe, commit and write,
       counters, interrupt masking, datapath reset sequence, access in the
       first cycle after reset, agreement of the C header, the register
       package and the include file
   * - Scheduler
     - timeline at every size and cadence, the long CP of symbol 0, RE order,
       symbol kinds, regions, bank bits, windows, prefetch lead, expected
       link alignment, backlog gating, early strobe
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
       boundaries, flush sequence, random backpressure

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
* calibration subcarriers and missed calibration symbols: calibration tests
  against the channel generator's true gains with delay, when the option is
  built.

Cover points
------------

The coverage run (when it is added) counts these points from the top-level
tests: every FFT size, cadence 1, 2 and 4, every symbol kind, one- and
two-symbol occasions, comb 2 and 4, every coefficient set of the smoothing
FIR, masks of 1 and 16 layers and an empty mask, an allocation boundary, a
floored pivot, a tag error, an incomplete RE, a live drop with and without a
null beat, a backlog discard, a datapath reset with the sink stalled, and
every commit status code.
