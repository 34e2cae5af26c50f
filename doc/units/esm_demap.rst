RE demapper (esm_demap)
=======================

Each slice has one demapper between its FFT reorder RAM and its estimator and
matched filter. For every RE that the scheduler issues, the demapper reads the
RE's bin from the reorder RAM, normalizes each of the four antennas to 16-bit
I and Q with the antenna's FFT exponent, and sends the RE to the estimator
(pilot and calibration REs) or to the matched filter (live data REs), exactly
``LAT_DMP`` (6) cycles after the issue. Data REs of the symbols before the
slot's first pilot occasion (PRE_PILOT) are written to the RE buffer instead
and sent to the matched filter later, when the scheduler issues them again as
BACKLOG REs. The demapper has no state that depends on slice data, so every
slice produces its outputs in the same cycles.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 26 8 22 44

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1
     - clock, asynchronous active-low reset
   * - ``reg_dp_clear``
     - in
     - 1
     - synchronous clear of the pipeline valid bits and the region status
   * - ``sch_re_valid``, ``sch_re_tag``, ``sch_re_ctl``
     - in
     - 1, ``TAG_W``, ``RECTL_W``
     - RE issue (``esm_tag.vh``)
   * - ``dmp_rd_en``, ``dmp_rd_bin``
     - out
     - 1, ``BIN_W``
     - reorder RAM read request, one cycle after the issue
   * - ``fft_rd_data``
     - in
     - ``4*2*FFT_STORE_W``
     - bin read, ``FFT_RD_LAT`` (2) cycles after the request. Antenna ``a``
       at ``[48a +: 48]``, I low
   * - ``fft_rd_exp``
     - in
     - ``4*FFT_EXP_W``
     - exponent of antenna ``a`` at ``[4a +: 4]``
   * - ``fft_rd_sym``, ``fft_rd_slot``, ``fft_rd_ok``
     - in
     - ``SYM_W``, ``SLOT_W``, 1
     - identity of the symbol in the reorder RAM, and its write is complete
   * - ``dmp_pilot_valid``
     - out
     - 1
     - pilot path RE (kinds PILOT_FIRST, PILOT_LAST, CAL)
   * - ``dmp_data_valid``
     - out
     - 1
     - data path RE (kinds LIVE, BACKLOG)
   * - ``dmp_pilot_y``, ``dmp_data_y``
     - out
     - ``4*CPLX_W``
     - antenna ``a`` at ``[32a +: 32]``, I in the low 16 bits, Q in the high
       16 bits
   * - ``dmp_pilot_exp``, ``dmp_data_exp``
     - out
     - ``4*FFT_EXP_W``
     - exponent of antenna ``a`` at ``[4a +: 4]``
   * - ``dmp_pilot_ok``, ``dmp_data_ok``
     - out
     - 1
     - the samples are valid. When clear, samples and exponents are 0.
   * - ``dmp_pilot_tag``, ``dmp_data_tag``, ``dmp_pilot_ctl``,
       ``dmp_data_ctl``
     - out
     - ``TAG_W``, ``RECTL_W``
     - tag and RE control of the issue, unchanged

The two output paths share their sample, exponent, ok, tag and control
registers. Only the valid bits differ, and the buses of a path hold the last
RE of either path while its valid is low.

Operation
---------

The kind field of the tag decides what happens to an issued RE:

.. list-table::
   :header-rows: 1
   :widths: 24 34 42

   * - Kind
     - Source
     - Destination, in cycle ``t + 6`` for an issue in cycle ``t``
   * - LIVE
     - reorder RAM
     - data path
   * - PILOT_FIRST, PILOT_LAST, CAL
     - reorder RAM
     - pilot path
   * - PRE_PILOT
     - reorder RAM
     - RE buffer, region ``ctl.region``, entry ``ctl.re``
   * - BACKLOG
     - RE buffer, region ``ctl.region``, entry ``ctl.re``
     - data path
   * - GRAM and unused codes
     - none
     - none

For the reorder RAM kinds, ``dmp_rd_en`` is high in cycle ``t + 1`` with
``dmp_rd_bin`` = ``ctl.bin``. In that same cycle the demapper samples
``fft_rd_exp``, ``fft_rd_sym``, ``fft_rd_slot`` and ``fft_rd_ok``, and the RE
is ok when ``fft_rd_ok`` is high, ``fft_rd_sym`` equals the tag's symbol and
``fft_rd_slot`` equals the tag's slot. The data arrives in cycle ``t + 3``.

The issue rate is at most one RE every ``RE_PERIOD`` cycles, and the
scheduler never issues a BACKLOG read of a region while a PRE_PILOT symbol is
writing it. A read and a write of the same region in one cycle would return
wrong data, because the region is one single-port RAM. The bound checker
asserts the issue rate and that no region is read and written in the same
cycle.

RE buffer
~~~~~~~~~

The RE buffer has three regions, each a single-port RAM of ``MAX_SC``
(3,276) words of 129 bits through ``esm_ram_sp``. Bits 127:0 hold the four
normalized samples in the layout of ``dmp_data_y`` and bit 128 holds the RE's
ok flag. A PRE_PILOT RE is written in cycle ``t + 6``, and a BACKLOG RE is
read in cycle ``t + 4``. A region code of 3, or an entry index of 3,276 or
more, writes nothing and leaves the region status alone, and a BACKLOG read
of it is not ok.

Every region also has a status register: a written bit, the symbol and slot
number, and the four exponents. A PRE_PILOT write sets the written bit and
records the tag's symbol and slot. A write whose ok is set also records the
RE's four exponents. A BACKLOG RE is ok when the stored ok bit is set, the
region's written bit is set, and the region's symbol and slot equal the tag's.
It leaves with the region's exponents. A region is simply overwritten by the
next PRE_PILOT symbol assigned to it.

Pipeline
--------

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - s0
     - issue inputs, kind decoded
   * - s1
     - ``dmp_rd_en`` and ``dmp_rd_bin`` driven from registers, FFT status
       sampled and compared with the tag
   * - s2
     - ok and exponents registered
   * - s3
     - reorder RAM data on ``fft_rd_data``
   * - s4
     - reorder RAM data registered; RE buffer read for BACKLOG
   * - s5
     - each component shifted right by its exponent, with the first dropped
       bit kept; RE buffer data on the RAM output; region status compared
       with the tag
   * - s6
     - rounding bit added, saturation, ok zeroing, output registers; RE
       buffer write for PRE_PILOT

Numerics
--------

Every stored component ``v`` (int24) of antenna ``a`` with exponent ``e``
(uint4, 0 to 15) becomes

``y = sat(round_shift(v, e), 16)``

with the operators of the numerics document. The demapper computes it as
``floor_shift(v, e)`` plus bit ``e - 1`` of ``v`` (for ``e > 0``), which is the
same number. When ok is clear, the four samples and exponents are output as
0. A BACKLOG RE leaves with exactly the 16-bit samples that were written, so
the normalization is done once per RE. No other arithmetic is done.

For a test against a float reference, ``y`` differs from ``v / 2^e`` by at
most 0.5 unless it saturates, and it saturates only where
``v / 2^e >= 32767.5`` or ``v / 2^e < -32768.5``.

Unit test
---------

The unit test in ``dv/unit/demap`` replaces the FFT with a reorder RAM model
in the testbench, loaded with random int24 samples, and status values set by
the test. A Python script writes the RE issues and the expected output of each
RE from a float64 model of the normalization and of the RE buffer. Because
``v / 2^e`` is exact in float64, samples are compared with no tolerance.
The testbench checks that every RE leaves on its path exactly ``LAT_DMP``
cycles after its issue, with its tag and control, and that nothing else
leaves.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Expected
   * - LIVE, PILOT_FIRST, PILOT_LAST, CAL, GRAM and an unused kind, with
       exponents 0, 3, 8 and 15
     - routing by kind, normalization with saturation
   * - tags with a wrong symbol or slot, and ``fft_rd_ok`` low
     - ok clear, zero samples and exponents
   * - PRE_PILOT symbols into regions 0, 1 and 2 (region 2 with
       ``fft_rd_ok`` dropping halfway), then BACKLOG reads of all three in
       random order
     - stored samples, per-RE ok and the region's exponents
   * - region code 3 and entry 3,276
     - no write, BACKLOG read not ok
   * - region 0 rewritten while region 1 drains and LIVE REs pass, then
       reads of both symbols of region 0
     - new symbol ok, old symbol not ok
   * - datapath clear with an RE in flight
     - no output, region status cleared

Run it with ``make test TESTS=demap``.
