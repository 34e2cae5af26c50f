Ingest (esm_ingest)
===================

Each slice has one ingest unit on its input port. The unit matches the
first-sample markers of the port to the symbol windows of the central
timeline, removes the cyclic prefix, applies the per-antenna gain and passes
the ``4 N`` body samples of every accepted symbol to the FFT, antennas
interleaved 0 to 3. The port has no TREADY and the unit never stalls it. A
symbol that cannot be matched is dropped and counted, and the FFT then sees
no sample of it.

The unit has no parameter. ``esm_top`` selects the gains and antenna mask
bits of slice ``s`` (array antennas ``4 s + a``, ``a`` = 0 to 3) from both
descriptor banks and passes them to the slice, so every slice is the same
module.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 26 8 16 50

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
     - synchronous clear of all control state and pipeline valid bits
   * - ``s_tdata``
     - in
     - ``CPLX_W``
     - port sample, I in bits 15:0, Q in bits 31:16
   * - ``s_tuser``
     - in
     - 5
     - bit 0 first-sample marker, bits 4:1 symbol number
   * - ``s_tvalid``
     - in
     - 1
     - one sample in this cycle
   * - ``sch_sym_valid``
     - in
     - 1
     - symbol window pulse at the nominal first sample
   * - ``sch_sym_num``, ``sch_sym_slot``
     - in
     - ``SYM_W``, ``SLOT_W``
     - symbol and slot number of the window
   * - ``sch_sym_cp``, ``sch_sym_size``
     - in
     - ``CP_W``, ``FFT_SIZE_W``
     - CP length in samples per antenna, FFT size code
   * - ``sch_sym_cadence``
     - in
     - ``CADENCE_W``
     - cycles per port sample, which sets the symbol's deadline
   * - ``sch_sym_dbank``, ``sch_sym_type``
     - in
     - 1, ``SYMT_W``
     - descriptor bank and symbol type of the window
   * - ``reg_slice_gain0``, ``reg_slice_gain1``
     - in
     - ``ANT_PER_SLICE*GAIN_W``
     - gains of the slice's antennas in descriptor bank 0 and 1, antenna
       ``a`` in bits ``16 a + 15`` to ``16 a``
   * - ``reg_slice_mask0``, ``reg_slice_mask1``
     - in
     - ``ANT_PER_SLICE``
     - antenna mask bits of the slice's antennas in bank 0 and 1
   * - ``reg_intake_stop``
     - in
     - 1
     - discard every input sample
   * - ``ing_valid``, ``ing_data``
     - out
     - 1, ``CPLX_W``
     - gained body sample, I in bits 15:0, Q in bits 31:16
   * - ``ing_first``, ``ing_last``
     - out
     - 1
     - first body sample (antenna 0), last body sample (antenna 3), both with
       ``ing_valid``
   * - ``ing_abort``
     - out
     - 1
     - pulse, the symbol in progress is cut and must not be written
   * - ``ing_size``, ``ing_sym``, ``ing_slot``
     - out
     - ``FFT_SIZE_W``, ``SYM_W``, ``SLOT_W``
     - identity of the symbol, valid with ``ing_first`` and held until the
       next ``ing_first``
   * - ``evt_misalign``
     - out
     - 1
     - pulse per dropped symbol
   * - ``evt_sat``
     - out
     - ``ANT_PER_SLICE``
     - pulse per saturated sample of antenna ``a`` at bit ``a``
   * - ``evt_reset_discard``
     - out
     - 1
     - pulse per sample discarded during intake stop

Alignment
---------

Cycles below are counted at the unit's inputs. A window is opened by a cycle
``P`` with ``sch_sym_valid`` high, and a marker is a cycle ``M`` with
``s_tvalid`` and ``s_tuser[0]`` high. The sample of cycle ``M`` is sample 0
of the port symbol, and every later cycle with ``s_tvalid`` high adds one
sample. A marker is matched to a window when all of the following hold:

* ``|M - P| <= PORT_SKEW_MAX`` (64), so a port may lead or lag by 64 cycles;
* ``s_tuser[4:1]`` on the marker equals ``sch_sym_num``;
* every sample received from cycle ``M`` up to and including cycle
  ``max(M, P)`` is a CP sample, that is, their number is at most
  ``4 CP``. With a lagging port this needs ``CP >= 1``, and with a port that
  leads by 64 cycles at cadence 1 it needs ``CP >= 17``.

A window stays open from cycle ``P`` through ``P + 64``, and a marker waits
for a window from cycle ``M`` through ``M + 64``. A matched symbol takes the
CP length, FFT size, symbol and slot number, descriptor bank and type of its
window. Within the symbol, samples 0 to ``4 CP - 1`` are dropped, samples
``4 CP`` to ``4 CP + 4 N - 1`` are the body, and the symbol ends after its
last body sample. Sample ``i`` belongs to antenna ``i % 4``. Samples outside a
matched symbol are discarded without an event.

A matched symbol also has a deadline, the last cycle in which a port that lags
by the full 64 cycles delivers the last body sample. With ``P`` the window
pulse and ``c`` the window's cadence, the deadline is
``D = P + c (4 CP + 4 N - 1) + PORT_SKEW_MAX``, which is ``T_s + 64`` on the
central timeline. A symbol that is still open
after its input cycle ``D`` is closed there, so a port that stops inside a
symbol cannot keep the FFT waiting for the next marker. A cadence other than 2
or 4 is taken as 1 for the deadline.

A symbol of type EMPTY is matched like any other but none of its samples are
passed, and an EMPTY window that closes without a marker is not counted.

Error cases
~~~~~~~~~~~

Each of the following is a misalignment event:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - A marker waits 64 cycles without a window (it expires in cycle
       ``M + 64``)
     - The port symbol is dropped.
   * - A marker meets an open window with a different symbol number, or with
       too many samples already received
     - The port symbol is dropped. The window stays open for another marker.
   * - A window other than EMPTY closes in cycle ``P + 64`` without a marker
     - Nothing is passed for that window.
   * - A new window pulse while a window is still open without a marker
     - The old window closes as above, the new one opens.
   * - A new marker while a marker is waiting
     - The waiting port symbol is dropped.
   * - A new marker before the last body sample of a matched symbol (a cut
       symbol)
     - If ``ing_first`` of the symbol has been sent, ``ing_abort`` is
       pulsed. The new marker is then matched as usual.
   * - The last body sample has not arrived in the deadline cycle ``D`` (a
       timed-out symbol, such as a port that stops inside a symbol)
     - The symbol is closed in cycle ``D``. If ``ing_first`` has been sent,
       ``ing_abort`` is pulsed. Samples that arrive later without a marker are
       discarded.

One dropped symbol often gives two events, such as a late marker after its
window closed. To count it once, ``evt_misalign`` pulses for an event only
when no pulse was given in the previous 129 cycles (``2 PORT_SKEW_MAX + 1``),
and an event within that time is merged into the earlier pulse. Symbols are
at least 4,096 cycles apart, so events of different symbols are never merged.

A timeout is the exception. Its deadline falls up to 64 cycles after the next
symbol's window pulse, next to that symbol's own events, so a timeout always
gives its own pulse, neither merged into an earlier pulse nor starting a merge
interval. A timeout and another event in the same cycle give one pulse, which
starts a merge interval. With a port that stops inside symbol ``s`` and stays
silent through symbol ``s+1``, the slice therefore counts two events, one per
symbol.

Intake stop and clear
~~~~~~~~~~~~~~~~~~~~~

While ``reg_intake_stop`` is high, every input sample is discarded and gives
one ``evt_reset_discard`` pulse, window pulses are ignored, and the open
window, the waiting marker and any symbol in progress are cleared without a
misalignment event. A cut symbol whose ``ing_first`` was sent gets
``ing_abort``. While ``reg_dp_clear`` is high, all control state and all
pipeline valid bits are cleared, and input samples are discarded and counted
as during intake stop.

Pipeline
--------

The unit registers its inputs and passes a sample through four stages. A
port sample in input cycle ``t`` leaves on ``ing_*`` in cycle ``t + 4``, and
``ing_abort`` for a cut in input cycle ``t`` also appears in cycle ``t + 4``.
``ing_abort`` is never in the same cycle as ``ing_valid``.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - s0
     - input registers, window and marker matching, sample classification
   * - s1
     - gain and mask of the sample's antenna selected
   * - s2
     - I and Q products registered
   * - s3
     - rounding and saturation, output registers and ``evt_sat``

``evt_misalign`` is pulsed two cycles after the input cycle of its event,
and ``evt_reset_discard`` two cycles after the input cycle of its sample. The
unit has no memory. An FFT size code other than 1024, 2048 or 4096 is taken
as 1024.

Numerics
--------

The gain ``g`` of antenna ``a`` of slice ``s`` (uint16, 14 fraction bits)
is field ``DESC_GAIN_LSB + 16 (4 s + a)`` of the descriptor bank of the
symbol's window, and the mask bit is ``DESC_ANT_MASK_LSB + 4 s + a``.
``esm_top`` selects both for the slice, and the unit reads them from the
port of the window's bank in the cycle in which the symbol is matched and
holds them for the symbol. For every body sample ``x`` (int16 I and Q):

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Quantity
     - Rule
   * - product ``p``
     - ``x * g``, exact (33-bit signed)
   * - gained sample
     - ``sat(round_shift(p, 14), 16)`` per component
   * - masked antenna
     - 0 in I and Q
   * - ``evt_sat[a]``
     - one pulse with a sample of antenna ``a`` whose I or Q, or both, was
       clamped by ``sat``. Never for a masked antenna, and never for CP
       samples or dropped symbols, because they are not multiplied.

The product is exact and rounded once, so the output equals the float64
value ``x g / 2^14`` rounded half up and clamped to ``[-32768, 32767]``.

Unit test
---------

The unit test in ``dv/unit/ingest`` drives one timeline of window pulses and
port symbols. A Python script writes the stimulus and predicts every output
event with its exact cycle from the rules above, with the gain computed in
float64. The testbench compares every cycle, so order, counts, flags and the
four-cycle latency are all checked exactly, and the bound checker runs
alongside. The float64 product of an int16 sample and a uint16 gain is exact,
so the expected samples are compared with no tolerance.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Expected
   * - markers at -64, 0 and +64 cycles, at 1024, 2048 and 4096 points, at
       cadence 1, 2 and 4
     - body passed, CP removed, gains of the window's bank
   * - markers at -65 and +65 cycles, a wrong symbol number, no marker, a
       short CP with a 64-cycle lead
     - symbol dropped, one ``evt_misalign`` each
   * - a new marker 1,000 body samples in, and one inside the CP
     - ``ing_abort`` only for the first, one event each
   * - EMPTY window with and without a marker
     - nothing passed, no event
   * - antenna 2 masked in bank 1, a gain of ``0xFFFF`` in bank 0
     - zeros, saturation pulses per antenna
   * - intake stop inside a body, a datapath clear inside an intake stop
     - ``ing_abort``, one ``evt_reset_discard`` per sample
   * - a port that lags by 64 cycles at cadence 2 and 4 and ends in its deadline
       cycle
     - body passed, no event
   * - a port that stops in the body (at lag 0 and 64), in the CP at cadence 2,
       after one body sample at cadence 4, in an EMPTY symbol, and one sample
       short of the end, each followed by two back-to-back windows, with the port
       resuming at the next window, the one after, or never
     - ``ing_abort`` where a body sample was sent, one unmerged event for the
       timeout, one event per later window without a marker, the resumed
       symbol passed unchanged

Run it with ``make test TESTS=ingest``.
