Calibration unit (esm_cal)
==========================

The calibration unit runs the reciprocity calibration of the full build. It
keeps the position of the calibration run and tells the slices which step and
accumulation buffer the current calibration symbol uses. After each group's
last symbol it reads the sixteen slices' responses over the readback bus into
its response RAM. At the end of the run it solves, per subband, for one
complex correction per antenna: it starts every antenna from its pair with
the reference antenna (or through those antennas), runs the configured number
of Gauss-Seidel sweeps, each followed by a common-mode correction, and writes the corrections into the buffer of the correction RAM that
is not current. The export reads the current corrections, and the host reads
them, the valid bits and the status through the calibration window.

The solve is split into a precompute and the sweeps. The precompute reads the
response RAM twice per subband and leaves a normalized matrix ``Q`` per
subband in the Q RAM. The sweeps then need no division and no exponent
handling: each row is one complex dot product of 64 terms, eight terms per
cycle. The precompute also leaves each row's start value and start scale in
the row's own-group word of the Q RAM, which the sweeps never use, so the two
start passes run on the sweep datapath. The response RAM is free again once
the precompute ends. The next run's first readback can be due before that,
and a guard holds it until then (see Readback).

The precompute is ``esm_cal_pre``: it sequences the two passes, sums the
denominators in pass 1 and takes their reciprocals. Its sub-module
``esm_cal_qword`` buffers the response words of pass 2 and computes the ``Q``
entries.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 26 6 16 52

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
     - datapath reset: abandons a run or a solve
   * - ``reg_desc0``, ``reg_desc1``
     - in
     - ``DESC_W``
     - descriptor banks, selected by ``TAG_DBANK_BIT`` of the RE tag
   * - ``reg_cal_enable``
     - in
     - 1
     - ``CAL_CTRL.ENABLE``
   * - ``reg_cal_groups``
     - in
     - ``REG_CAL_GROUPS_W``
     - ``CAL_CTRL.GROUPS``, 0 counts as 16
   * - ``sch_re_valid``, ``sch_re_tag``, ``sch_re_ctl``
     - in
     - 1, ``TAG_W``, ``RECTL_W``
     - RE broadcast of the scheduler
   * - ``cal_dbank_busy``
     - out
     - 2
     - descriptor bank of the calibration RE issued in the previous cycle,
       whose calibration fields were read then (one bit per bank, from a
       register; the scheduler's own busy bit covers the cycle of issue)
   * - ``cal_run_active``, ``cal_run_step``, ``cal_run_buf``
     - out
     - 1, ``CAL_STEP_W``, 1
     - run state to the slices: accumulate, step ``u``, buffer ``g % 2``
   * - ``cal_rb_req``, ``cal_rb_req_buf``, ``cal_rb_req_words``
     - out
     - 1, 1, ``RB_WORDS_W``
     - readback request, held until ``cal_rb_grant``; words is ``4 S``
   * - ``cal_rb_grant``
     - in
     - 1
     - one-cycle grant of the readback multiplexer
   * - ``rb_rsp_valid``, ``rb_rsp_kind``, ``rb_rsp_slice``, ``rb_rsp_word``
     - in
     - 1, ``RB_KIND_W``, ``SLICE_W``, ``RB_WORDS_W``
     - response word, its kind, slice and word index
   * - ``rb_rsp_data``, ``rb_rsp_exp``, ``rb_rsp_ok``, ``rb_rsp_last``
     - in
     - ``RB_DATA_W``, ``EXP_W``, 1, 1
     - four int24 complex responses, the word exponent, the slice's ok flag,
       last word of the request
   * - ``exp_cor_rd_en``, ``exp_cor_rd_buf``, ``exp_cor_rd_sb``,
       ``exp_cor_rd_ant``
     - in
     - 1, 1, ``CAL_SB_W``, ``ANT_W``
     - correction read of the export
   * - ``cal_cor_rd_data``
     - out
     - ``COR_W`` (40)
     - correction (I in 19:0, Q in 39:20), ``COR_RD_LAT`` (2) cycles after
       the read
   * - ``cal_cor_buf``, ``cal_cor_solved``, ``cal_cor_sb_prbs``
     - out
     - 1, 1, ``DESC_SB_PRBS_W``
     - current buffer, any solve finished, subband size of the solution
   * - ``exp_cor_lock``, ``exp_cor_lock_buf``
     - in
     - 1, 1
     - the export holds a buffer
   * - ``reg_cal_ctrl_change``
     - in
     - 1
     - a write of ``CAL_CTRL`` that changes ``ENABLE`` or ``GROUPS``, which
       clears the position ``p`` and abandons a run that has begun
   * - ``reg_cal_skipped_clear``
     - in
     - 1
     - a write of 1 to ``CAL_EVENTS.SKIPPED``
   * - ``cal_skipped``
     - out
     - 1
     - ``CAL_EVENTS.SKIPPED``, from a register
   * - ``reg_cal_rd_en``, ``reg_cal_rd_word``
     - in
     - 1, 11
     - host read of word ``(address - REG_CAL_BASE) / 4``
   * - ``cal_rd_valid``, ``cal_rd_data``
     - out
     - 1, 32
     - host read answer, one pulse
   * - ``evt_cal_done``
     - out
     - 1
     - one pulse per completed solve, in the first cycle that shows its
       buffer
   * - ``evt_cal_skip``
     - out
     - 1
     - one pulse per skipped calibration symbol, registered, one cycle
       after the symbol's first RE
   * - ``evt_cal_sat``
     - out
     - 1
     - one pulse per saturated correction of a completed solve, one per
       cycle from the cycle of ``evt_cal_done``

Run control
-----------

The unit keeps the calibration symbol position ``p`` of the specification
(``pos_q``) and the last position ``4 G - 1`` of the group cycle, registered
from ``reg_cal_groups`` (0 and values above 16 count as 16). A calibration
symbol is in flight from its first calibration RE (an RE of kind
``KIND_CAL``) until ``CAL_ADVANCE_DELAY`` (64) cycles after the RE that
carries ``RECTL_SYM_LAST_BIT``. At that cycle the symbol ends, and ``p``
advances when ``reg_cal_enable`` was set at the symbol's first RE, from
``4 G - 1`` back to 0. ``reg_cal_ctrl_change`` clears ``p`` and takes the
symbol in flight out of the count, and ``reg_dp_clear`` clears ``p`` as well.
The register file sends ``reg_cal_ctrl_change`` only for a write that changes
``ENABLE`` or ``GROUPS``, so a write that leaves both as they were changes
nothing in this unit.

A run is armed (``cal_run_active`` high) in a cycle in which ``p`` is 0,
``reg_cal_enable`` is set, no symbol is in flight, no calibration RE arrives
and no completed run waits for its last readback or for its solve to start. While
the run is armed, ``p`` is its run position ``n``, and the broadcast is
``cal_run_step = n % 4`` and ``cal_run_buf = (n / 4) % 2``. When a symbol with
``u = 3`` ends, the unit requests the readback of group ``n / 4``. When symbol
``4 G - 1`` ends, ``cal_run_active`` drops and the run is complete. Its solve
starts four cycles after the last response word of the last group if no other
solve runs, and the unit can arm the next run in the cycle after that, at the
next ``p = 0``.

A calibration symbol whose first RE arrives while ``reg_cal_enable`` is set
and no run is armed is skipped: the slices do not accumulate it,
``evt_cal_skip`` pulses once and ``CAL_EVENTS.SKIPPED`` (``cal_skipped``,
also read as ``CAL_STATUS.SKIPPED``) is set until ``reg_cal_skipped_clear``.
Both the skip pulse and the bit come from registers that take the skip in the
cycle of the symbol's first RE, and a skip in the cycle of the clear leaves
the bit set. Arming is
held off in a cycle that carries a calibration RE, so a symbol whose first RE
comes in a cycle in which the run would otherwise arm is skipped, moves ``p``
past 0, and the run is armed only at the start of the next group cycle. Every calibration symbol that begins while
``reg_cal_enable`` is set is therefore either accumulated in full or skipped,
and a skip never shifts the group order.

For every calibration RE of the run the unit copies the descriptor fields it
needs (antenna mask, reference antenna, sweeps, ``S`` and ``SB_PRBS``) from
the bank that the tag names. The solve copies them again at its start,
together with the valid bits and the row exponents, and uses only its own
copies, so the solve uses the descriptor of the run's last calibration symbol
even when the next run has begun.

When you clear ``reg_cal_enable`` the run is abandoned: the broadcast goes
idle at once and no solve follows. ``reg_cal_ctrl_change`` abandons the run in
the same way when ``p`` is above 0 or a symbol is in flight, and leaves a run
that is armed at ``p = 0`` with no symbol in flight armed. A request that was
made keeps ``cal_rb_req`` up until its grant, as the handshake requires, and
its response words are dropped. ``reg_dp_clear`` abandons a run and any solve
in the same way and also drops a pending request, because the multiplexer is
cleared with it. The corrections and the current buffer are kept.

Once the last symbol of a run has ended, neither ``reg_cal_enable`` nor
``reg_cal_ctrl_change`` affects the run: the readback of its last group
completes and its solve runs or waits as usual.

``CAL_STATUS.BUSY`` is the OR of four flags. The run unit's wait output
``run_waiting`` (``complete_wait_q``) is set when the last symbol of a run
ends and cleared when the run is reported complete after its last readback.
``pending_q`` is set in that same edge and cleared when the solve starts, and
``solve_busy`` and ``cor_busy`` cover the solve and the correction write. The
wait hands over to ``pending_q`` in one edge, and the solve leaves its idle
state in the edge at which ``pending_q`` falls, so BUSY has no gap from the
end of the run's last symbol to the end of its solve.

A run that completes while the previous solve is still sweeping leaves its
solve waiting, and while a solve waits no new run is armed, which keeps the
waiting solve's responses from being overwritten. This only happens with
short runs back to back and many sweeps (see the schedule below). The
symbols that arrive meanwhile are skipped, and so are the following ones up
to the next ``p = 0``. Back-to-back runs also need the last group's readback
to finish and the solve to start before the next symbol begins, or the whole
next group cycle is skipped. The readback takes ``64 S`` response cycles plus
the wait for the grant and the gaps of the multiplexer, so this depends on the
time from the end of one calibration symbol to the first RE of the next (see
the limits below).

Solve schedule
--------------

The solve runs on a fixed schedule whatever the data. It precomputes every
subband first, so that the response RAM is free as early as possible, then
solves the subbands one after the other (two start passes and the sweeps) and
hands each subband's 64 corrections to the writer of the correction RAM.

.. list-table::
   :header-rows: 1
   :widths: 34 16 50

   * - Step
     - Cycles
     - Work
   * - Pass 1, per subband
     - 520
     - two response words per cycle (one per bank), four lanes each: the
       squared magnitudes, aligned and added into the 64 denominators and
       the 64 start denominators
   * - Reciprocals, per subband
     - 146
     - one denominator per cycle through the 13-stage reciprocal unit, the
       64 denominators and then the 64 start denominators
   * - Pass 2, per subband
     - 978
     - 120 group pairs of eight words each, four ``Q`` entries (one Q RAM
       word) per cycle
   * - Pass 3, per subband
     - 146
     - 16 blocks, one per group paired with the reference group: the start
       value with the start reciprocal, the start scale, and one own-group
       word per row
   * - Precompute, per subband
     - 1,793
     - the four steps above with their hand-over cycles
   * - Start or sweep pass, per subband
     - 689
     - 64 rows of eight cycles (eight terms per cycle) and a wait of 11
       cycles before each group's first row, two start passes and then
       ``W`` sweeps
   * - Common-mode pass, per subband and sweep
     - 523
     - a wait of 11 cycles for the sweep's last write-back, then 64 rows of
       eight cycles without write-back and without the wait between groups
   * - Common-mode factor, per subband and sweep
     - about 31
     - the rest of the row pipeline, the accumulation, the normalization,
       the 13-stage reciprocal unit and the products of ``alpha``
   * - Scaling, per subband and sweep
     - 67
     - one row per cycle through the three-stage complex multiplier
   * - Corrections, per subband
     - about 130
     - 64 entries at two cycles each, four for a flagged antenna
   * - Unused subbands
     - 128 each
     - ``COR_UNITY`` for subbands ``S`` to 7

A solve of ``S`` subbands with ``W`` sweeps therefore takes about
``1,793 S + (689 (W + 2) + 621 W + 130) S + 128 (8 - S)`` cycles from the
last response word to ``evt_cal_done``: 28,332 cycles for ``S = 2`` and the
default ``W = 8``, measured by ``make test TESTS=cal_basic_s1`` (18,394
without the common-mode correction), about 110,200 for ``S = 8`` with the
default and about 183,600 for the largest case (``S = 8``, ``W = 15``). The
response RAM is read only during the first ``1,793 S`` cycles (at most
14,344), which the common-mode correction does not change. The next run can
arm in the cycle after the solve starts, and its first readback request comes
when its fourth symbol ends. That is three symbol periods, the REs of the
fourth symbol and the 64 cycles of the advance after the solve started, at
the earliest about 13,320 cycles with 1024 points, cadence 1, the shortest
legal CP (4,356 cycles per symbol) and 8 PRBs (192 cycles of REs). The
request can therefore come about 1,000 cycles before an eight-subband
precompute ends, and the guard of the readback section then holds it until
the precompute ends. With the calibration symbols evenly spaced this does
not happen: the previous run's last readback takes at least ``64 S`` cycles
after its last symbol, so the next symbol begins about 3,600 cycles after the
solve starts, less the time that readback waited for its grant. The guard is
reached only when that readback waits more than about 2,500 cycles or the
next run's first symbol comes off the previous run's spacing (in a later
slot, for example). A run of 16 groups takes at
least 64 symbols (278,784 cycles), longer than the largest solve, so only
runs of fewer groups can find the previous solve still running.

A solve whose set ``P`` is empty (no eligible antenna outside the
reference's group has a valid pair with the reference) fails. The flag is
registered from the solve's copies in the cycle after the start and is read
when the precompute of subband 0 ends, 1,793 cycles after the start.

A solve whose reference is silent in a subband fails too. While pass 2
writes the ``Q`` words of a subband, the precompute notes whether the word of
a row in ``P`` and the reference's group has a nonzero entry of the
reference (I or Q), two register stages after the word is formed. A subband
without such an entry is silent, and the solve collects the flag of every
subband. The check is read when the precompute of the last subband ends,
about ``1,793 S`` cycles after the start, before any start pass. A solve
without an anchor has failed at subband 0 by then, so it never reaches this
check.

A failed solve returns to idle at the end of the cycle in which its check is
read, without a start pass, a sweep or a correction write, and ``evt_cal_done`` does not pulse. In
the cycle in which it ends, the reports take its valid bits and excluded
pairs, every antenna flagged and none saturated. ``CAL_STATUS.NO_ANCHOR`` or
``CAL_STATUS.SILENT_REF`` is set by the cause and the other bit is cleared.
A completed solve clears both with ``evt_cal_done``.

The wait before a group's first row lets the previous group's results reach
the ``b`` registers, because the group's first row reads them in its last
two cycles. The four rows within a group do not read each other's results.
The row pipeline tracks a row in 11 stages (``PIPE_STAGES``), and a term
takes 12 register stages from its Q RAM read to the ``b`` write: the Q RAM
read with the selection of the ``b`` operands, the three stages of the complex
multiplier (operand registers, half products, their sum), the three adder
levels, the row accumulator, the rounding to ``v``, the two halves of the
product with ``rm``, their sum with the rounding bias, and the shift and
saturation that write ``b``. A group's first row is issued only when no row
is left in the pipeline, so it never reads a ``b`` that is still being
computed.
In the sweeps the scale is the identity, so a sweep gives the same ``b`` as a
plain rounding.

Readback
--------

The request for group ``g`` carries ``cal_rb_req_buf = g % 2`` and
``cal_rb_req_words = 4 S``. It is raised in the cycle after the advance,
unless the precompute of the previous run is still reading the response RAM,
in which case it waits for the precompute to end. With eight subbands and
few PRBs per symbol this can happen to group 0 of a run that arms right
after a solve starts (see the schedule above). The guard keeps the readback
from overwriting responses that are still being read, and the readback,
delayed by about 1,000 cycles at most, still completes long before group 2
starts accumulating. The multiplexer answers with ``4 S`` words from each
slice ``k`` in order, slice 0 first. Word ``e = 4 b + a`` of slice ``k``
holds the responses ``h(4 g + a -> 4 k + l)`` of subband ``b`` for ``l`` = 0
to 3. The unit writes every word into the response RAM, and sets the valid
bit of (group ``g``, slice ``k``) to the AND of the ok flags of that slice's
words. Words of other kinds are ignored.

The readback of a group takes ``64 S`` response cycles plus the gaps of the
multiplexer, at most a few hundred cycles after the grant. Group ``g + 2``
starts accumulating four calibration symbols after group ``g``'s last one, so
the readback always completes in time. The bound checker asserts that no new
request is made while one is outstanding.

While the words arrive, the unit keeps ``X[k][b]``, the largest exponent of a
word that slice ``k`` received in subband ``b`` from another group with the ok
flag set. It is cleared in every cycle in which a run could be armed and is used by
the precompute. The
largest exponent of a band's four words is folded into the table two cycles
after the band's last word, and the run is reported complete one cycle after
that, so the solve always sees the whole table.

Memories
--------

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - Memory
     - Organization
     - Content
   * - Response RAM
     - two banks of 4,096 x 198 (``esm_ram_sp``)
     - word ``(g, k, b, a)`` in bank ``a % 2`` at address
       ``512 b + 32 g + 2 k + a / 2``: four int24 I and Q pairs (lane ``l``
       at ``[48 l +: 48]``, I low) and the exponent clamped to 6 bits
   * - Q RAM
     - two banks of 4,096 x 192 (``esm_ram_sp``)
     - entries ``Q[b][i][j]`` for the four columns ``j`` of group ``K``
       in bank ``K % 2`` at address ``512 b + 8 i + K / 2``, entry ``j % 4``
       at ``[48 (j % 4) +: 48]``, I low. The row's own group ``K = g_i``
       holds ``T_i`` in entry 0 and ``rm_i`` (23:0) and ``t_i`` (28:24) in
       entry 1
   * - Correction RAM, export copy
     - two RAMs of 512 x 40 (``esm_ram_sp``), one per buffer
     - correction of antenna ``ant`` in subband ``sb`` at ``64 sb + ant``
   * - Correction RAM, host copy
     - 1,024 x 40 (``esm_ram_sp``)
     - both buffers, buffer ``c`` at ``512 c + 64 sb + ant``
   * - Registers
     - flops
     - valid bits (256, plus the solve's copy and the reported copy),
       ``X`` (16 x 8 x 6, plus the solve's copy), the 64 denominators of the
       subband being precomputed, their reciprocals and bit lengths, the 64
       sweep values ``b``, a written flag per correction buffer

The two copies of the correction RAM are written together. The export reads
its copy every cycle if it needs to, and the host and the copying of previous
corrections share the host copy, where the host read has priority.

The fakeram macros have no write mask, so every RAM word is written whole:
the response RAM a readback word at a time and the Q RAM four entries of one
row at a time.

Numerics
--------

Notation follows the numerics document. Antenna ``i`` is in group (and slice)
``g_i = i / 4``, lane ``l_i = i % 4``. ``h(t -> r)`` in subband ``b`` is the
response read back from slice ``r / 4``, word ``4 b + t % 4``, lane ``r % 4``
of group ``t / 4``'s readback, with int24 mantissas ``m(t -> r)`` (I and Q) and
the word exponent ``x(t -> r)`` (clamped to 63), so that its value is
``m * 2^x``. ``valid[g][k]`` is the valid bit of (group ``g``, slice ``k``)
from this run, ``mask`` the antenna mask and ``ref`` the reference antenna.

Pairs
~~~~~

Antennas ``i`` and ``j`` form a valid pair when ``g_i != g_j``,
``valid[g_i][g_j]`` and ``valid[g_j][g_i]`` are set, and neither ``mask[i]``
nor ``mask[j]`` is set. ``V_i`` is the set of ``j`` that form a valid pair with
``i``.

* An antenna is flagged when it is masked or ``V_i`` is empty.
* The excluded-pair count is the number of unordered pairs ``{i, j}`` with
  ``g_i != g_j`` and neither antenna masked that are not valid pairs (at most
  1,920). Groups that did not transmit in the run (``G < 16``) count.

Row exponent
~~~~~~~~~~~~

``X[k][b]`` is the largest ``x(t -> r)`` over all words with ``t / 4 != k``,
``r / 4 = k`` and ``valid[t / 4][k]`` set, and 0 if there is none. Every
response of a valid pair therefore has ``x(j -> i) <= X[g_i][b]``. Row ``i``
uses ``X_i = X[g_i][b]``.

Denominator and reciprocal
~~~~~~~~~~~~~~~~~~~~~~~~~~

For each subband ``b`` and antenna ``i``::

   D_i = sum over j in V_i of floor_shift(mI^2 + mQ^2, 2 (X_i - x(j -> i)))

with ``mI``, ``mQ`` the mantissas of ``m(j -> i)``. The sum is exact: each
term is below ``2^48`` and ``D_i`` below ``2^54``. When ``D_i = 0`` the row is
empty: its ``Q`` entries are zero and the sweeps leave ``b_i`` unchanged.

Otherwise ``p_i = bitlen(D_i)`` and the reciprocal unit of the LDL^H engine
(``esm_ldl_recip``, defined in the LDL^H engine document) takes the 25-bit
value ``floor_shift(D_i, max(p_i - 25, 0))`` and returns ``r_i`` (24 bits).
Then ``1 / D_i`` is about ``r_i * 2^(-23 - p_i)``.

Normalized matrix
~~~~~~~~~~~~~~~~~

For a valid pair, with ``m1 = m(i -> j)``, ``x1 = x(i -> j)``,
``m2 = m(j -> i)`` and ``x2 = x(j -> i)``:

#. ``u = round_shift(conj(m2) * r_i, 23)`` per component, that is
   ``uI = round_shift(m2I r_i, 23)`` and ``uQ = round_shift(-m2Q r_i, 23)``
   (each fits int26);
#. ``w = m1 * u``, the exact complex product (int50 per component);
#. ``s = p_i + 2 X_i - x1 - x2 - 18``, clamped to ``[-25, 51]``;
#. ``Q_ij = sat(round_shift(w, s), 24)`` per component, where a negative
   ``s`` is a left shift ``w * 2^(-s)``.

``Q_ij`` is int24 with 18 fraction bits and approximates
``h(i -> j) conj(h(j -> i)) / sum over V_i of |h(j -> i)|^2``. The clamp does
not change the result: a right shift of 51 or more gives 0 and a left shift of
25 or more saturates every nonzero ``w``. ``Q_ij`` is 0 when ``j`` is not in
``V_i`` or the row is empty.

Start
~~~~~

``P`` is the set of antennas ``i`` with ``g_i != g_ref`` that form a valid
pair with ``ref``. For every other antenna ``i`` that is not ``ref`` and not
flagged (phase 2), the start runs through ``P``. Each row has a start set
``S_i``: ``{ref}`` for ``i`` in ``P`` and ``P`` for the phase-2 rows. The
start denominator is the denominator restricted to the start set::

   DS_i = sum over j in V_i and S_i of floor_shift(mI^2 + mQ^2, 2 (X_i - x(j -> i)))

with the same exact sum as ``D_i``. ``pS_i = bitlen(DS_i)`` and ``rS_i`` is
the reciprocal of ``floor_shift(DS_i, max(pS_i - 25, 0))``, as for ``D_i``.

Each row gets a start value ``T_i`` (int24 I and Q, 18 fraction bits) and a
start scale ``(rm_i, t_i)``:

* For ``i`` in ``P`` with ``DS_i > 0``, ``T_i`` is the ``Q`` formula of the
  normalized matrix for the pair ``(i, ref)``, with ``rS_i`` and ``pS_i`` in
  place of ``r_i`` and ``p_i``, so ``T_i`` approximates
  ``h(i -> ref) / h(ref -> i)``. The scale is the identity,
  ``rm_i = 2^23`` and ``t_i = 23``.
* For a phase-2 row with ``DS_i > 0``, ``T_i = 0``. With
  ``d_i = floor_shift(D_i, max(p_i - 25, 0))``, ``z = d_i rS_i`` (exact) and
  ``L = bitlen(z)``, the scale is ``rm_i = floor_shift(z, L - 24)`` and
  ``t_i = 47 + pS_i - max(p_i - 25, 0) - L``, clamped to 0 to 31, so that
  ``rm_i 2^-t_i`` approximates ``D_i / DS_i``.
* For any row with ``DS_i = 0``, ``T_i = 2^18`` (1.0) and the scale is the
  identity.

Every ``b_j`` starts at ``2^18``. Two start passes follow, each visiting
``i = 0`` to 63 in order and skipping ``ref`` and the flagged antennas. Pass
A writes the rows in ``P``, pass B the phase-2 rows::

   n_i = T_i 2^18 + sum over j in C_i of Q_ij b_j     (exact complex sum)
   v_i = sat(round_shift(n_i, 18), 25)                 (per component)
   b_i = sat(round_shift(v_i rm_i, t_i), 24)           (per component)

where ``C_i`` is empty in pass A and ``P`` in pass B. Pass B reads only
values that pass A wrote, so its rows do not depend on each other. A phase-2
row gets ``D_i / DS_i`` times its row sum over ``P``, which is the phase-2
formula of the specification because ``Q_ij`` carries ``1 / D_i``. For the
other antennas of the reference group ``V_i`` lies inside ``P``, so
``DS_i = D_i``.

Sweeps
~~~~~~

``b_j`` is int24 with 18 fraction bits. A sweep visits ``i = 0`` to 63 in
order, skipping the reference antenna and empty rows::

   n_i = sum over j = 0 to 63 of Q_ij * b_j        (exact complex sum)
   b_i = sat(round_shift(n_i, 18), 24)             (per component)

Each ``b_i`` is written before the next row uses it (Gauss-Seidel). Because
``Q_ij = 0`` for ``j`` in the group of ``i``, the four rows of a group do not
depend on each other, which the hardware uses to overlap them. The number of
sweeps is ``D_CAL.SWEEPS``, and 0 selects 8.

Common-mode correction
~~~~~~~~~~~~~~~~~~~~~~

Every sweep, the last one included, is followed by a correction of the
common mode. It uses the rows ``E``: every ``i`` that is not ``ref`` and whose
row is not empty (``D_i > 0``), the rows that the sweeps write. ``u_i`` is
``b_i`` as the sweep left it, and the pass writes no ``b`` until the factor
is known, so every row reads the same ``u``. For every ``i`` in ``E``::

   y_i = sum over j != ref of Q_ij u_j                 (exact complex sum)
   v_i = sat(round_shift(y_i, 18), 25)                 (per component)
   a_i = u_i - v_i                                     (exact, int26)

The numerator and denominator are exact complex sums over ``E`` with 36
fraction bits (each below ``2^57`` per component)::

   num = sum over i in E of conj(u_i) Q_i,ref
   den = sum over i in E of conj(u_i) a_i

The factor ``alpha`` is int24 I and Q with 18 fraction bits. When ``den`` is
zero, ``alpha = 2^18`` (1.0). Otherwise, with ``bitlen`` of a magnitude:

#. ``Ld = bitlen(max(|denI|, |denQ|))``, ``sd = max(Ld - 24, 0)`` and
   ``dn = floor_shift(den, sd)`` per component (int25);
#. ``Ln = bitlen(max(|numI|, |numQ|))``, ``sn = max(Ln - 24, 0)`` and
   ``nn = floor_shift(num, sn)`` per component (int25);
#. ``M = dnI^2 + dnQ^2`` (exact, below ``2^49``), ``pM = bitlen(M)`` and
   ``rM`` the reciprocal unit's result for
   ``floor_shift(M, max(pM - 25, 0))``, as for ``D_i``;
#. ``g = nn * conj(dn)``, the exact complex product (int51 per component);
#. ``s = 5 + pM + sd - sn``, clamped to ``[-25, 75]``;
#. ``alpha = sat(round_shift(g rM, s), 24)`` per component, where
   ``g rM`` is exact and a negative ``s`` is a left shift.

Then every ``b_i`` with ``i`` in ``E`` becomes::

   b_i = sat(round_shift(alpha * u_i, 18), 24)         (per component)

where ``alpha * u_i`` is the exact complex product. A saturation in this
step marks the correction as saturated, as one in a sweep does. The
saturations of ``v_i`` and ``alpha`` do not. The reference antenna, the
flagged antennas and the empty rows keep their ``b``. With ``alpha = 2^18``
the step leaves every ``b_i`` unchanged.

Corrections
~~~~~~~~~~~

The correction of antenna ``i`` in subband ``b < S`` is::

   c_i = sat(round_shift(b_i, 4), 20)   (per component, 14 fraction bits)

written as I in bits 19:0 and Q in bits 39:20 of the 40-bit correction word.
A flagged antenna gets the word that the current buffer holds at the same
antenna and subband, which is ``COR_UNITY`` when the current buffer was never
written. Subbands ``S`` to 7 are written with ``COR_UNITY``. The reference
antenna's ``b`` stays ``2^18``, so its correction is ``COR_UNITY`` unless it
is flagged.

The unit keeps, for every antenna, the reference of its corrections in the
current buffer and whether any solve computed them. When a completed solve
switches the buffer, every antenna that it did not flag takes the solve's
reference, and a flagged antenna keeps the reference it had. The stale set
of the running solve (flagged, computed by an earlier solve, and with a
reference other than the solve's) is registered in every cycle from the
solve's copies, and at the switch it goes to ``CAL_STALE0`` and
``CAL_STALE1``. The reference of a completed solve is never flagged, because
a flagged reference leaves ``P`` empty.

A correction is saturated when a saturation above acted on its ``b_i`` in a
start pass, a sweep or a common-mode scaling, or when either component saturates in the conversion
to 20 bits. An unflagged saturated correction counts once in the solve's saturation
count and sets its antenna's bit in the solve's saturated set. When the
solve's buffer becomes current, the set goes to ``CAL_SATURATED0`` and
``CAL_SATURATED1`` and the count leaves as ``evt_cal_sat`` pulses, one per
cycle from the cycle of ``evt_cal_done`` (at most 512). A datapath reset
before the switch drops the count, and one after it does not stop the
pulses.

Accuracy
~~~~~~~~

The target is the float64 least-squares solution of the same responses, the
fixed point of the sweep formula. The start through the reference puts every
antenna within the noise of its own pair with the reference. The
denominators keep at least 30 significant bits for responses 40 dB below the
strongest word of the slice, and ``Q``, ``T`` and ``b`` have a step of
``2^-18``. The final rounding to 14 fraction bits costs at most about
``2^-15 / |c|`` radians, which stays inside the target for ``|c|`` above
about 1/16 (24 dB below the reference). A phase-2 row whose pairs with ``P``
are much weaker than its other pairs gets a coarse start, which the sweeps
then correct.

The numerics follow float64 closely: the calibration unit tests measured at
most 0.0643 degrees and 0.0110 dB between the corrections and a float64
solve with the same start, sweeps and common-mode corrections
(``make test TESTS='^cal_'``, without ``cal_saturate_s7``, whose saturated
corrections are only reported). The
distance from the converged solution is a property of the sweeps, not of the
numerics. The fixed point of the sweep formula lies below the true chain
ratios by a magnitude offset common to all antennas, because the noise in the
denominators pulls every row down and only the reference's share of each row
(about 1/60) pulls it back. The start does not carry that offset, and a
sweep alone removes only about 2% of it. The common-mode correction is the
Galerkin projection of the remaining error onto the current ``b`` of the rows
``E``, which removes that offset after each sweep. With it,
``make test TESTS=cal_model_scan`` (the model alone, 12 random settings from
10 to 35 dB SNR) measured up to 0.0263 degrees and 0.0033 dB against the
converged float64 solution after the default sweeps. Without it, the same
test measured up to 0.9965 degrees and 1.7101 dB, which missed the target
below about 27 dB.

``X`` takes the largest exponent over every direction with its ok flag set,
also one whose reverse direction turns out invalid or whose transmitting
antenna is masked. A large exponent there costs precision in the other rows
of the slice (two bits of ``D`` per bit of exponent difference) but no
saturation.

Synthesis
---------

Before the start passes were added, ``make synth UNIT=esm_cal`` met the clock
by the estimate of the layout with 8 ps of slack, with 169,807 cells, 27,050
registers and 164,018 um2, of which the 392 SRAM macros of the response and
Q RAMs (3.2 Mbit) and the correction RAM take about 139,000 um2. The worst
paths were the sweep's adder tree after the multipliers and the 24 x 26 bit
products of the precompute.

With the start passes, ``make synth UNIT=esm_cal`` misses the clock by 80 ps,
with 212,442 cells, 35,470 registers and 400 SRAM macros. The worst path
runs from the RE tag to ``cal_dbank_busy`` without a register, and the same
command on the unit before the change missed by 58 ps on that path (see the
known-issues list). The worst register-to-register path is a complex
multiplier of the sweep at -14.8 ps. ``make synth UNIT=esm_cal_sweep`` alone
meets the clock with 25 ps, with 63,629 cells and 8,956 registers, and its
new scale and write-back stages have more than 150 ps of slack.

With the common-mode correction, ``make synth UNIT=esm_cal`` misses the
clock by 75 ps by the estimate of the layout, with 261,336 cells, 40,338
registers and 179,953 um2 (see the known-issues list). The correction's
paths are not among the 15 worst.

With the calibration symbol position, the failed solve and the saturation
count of a completed solve, ``make synth UNIT=esm_cal`` met the clock by the
estimate of the layout with 73 ps of slack, with 262,068 cells, 40,363
registers, 180,068 um2 and 400 SRAM macros. The worst path is a product of
the precompute's ``Q`` entries (``recip_c1`` to ``scaled_i_c2``). None of the
new control paths is among the 12 paths that the estimate lists, and the
worst path from an input port there (``reg_dp_clear`` to the solve's copies)
has 200 ps. The RE decode is kept off the clear enables of the valid bits and
exponents, which it would otherwise reach through the arming condition.

The stale report of kept corrections (about 450 registers, and a registered
comparison of six bits per antenna) came after that run. The unit with it
was synthesized in the bottom-up ``make synth`` only (see "Whole block" in
the synthesis README), where it meets the clock by the estimate of the
layout with 12 ps of slack, with 259,193 cells and 40,941 registers.

With the ``CAL_EVENTS`` clear and the silent-reference check,
``make synth UNIT=esm_cal`` met the clock by the estimate of the layout with
1 ps of slack, with 259,304 cells, 40,952 registers, 179,992 um2 and 400
SRAM macros. The worst path is in the reciprocal unit of the precompute
(``y1_s10`` to ``part_hi_s11``), which the change does not touch, and none
of the new registers is an endpoint of the paths that the estimate lists.

The run control ``esm_cal_run``, the correction writer ``esm_cal_cor`` and
the precompute ``esm_cal_pre`` are laid out alone (see "Layout" in the
synthesis README), where each port has half the period. No input of these
sub-units reaches one of their outputs without a register, and the ports of
the unit keep the same cycles:

* ``esm_cal_run`` registers the skip pulse and holds ``CAL_EVENTS.SKIPPED``
  itself.
* The solve counts the cycle of its done pulse in its own busy bit, so the
  writer's busy bit leaves that pulse out. The writer sends its buffer switch
  as a due bit, and the unit drops it in a cycle of ``reg_dp_clear``.
* ``esm_cal_pre`` copies the reference antenna at its start, which sets the
  response RAM addresses of pass 3.

Their second layouts pass every check, and the synthesis README gives their
figures (Layout results).

Checkers
--------

``dv/checkers/esm_cal_chk.sv`` binds six checkers. ``esm_cal_chk`` checks
the readback request (held with its fields until the grant, dropped by a
datapath reset, never made while a readback is outstanding), assumes that the
multiplexer grants only a request and sends calibration words only after a
grant, assumes that the export reads only a buffer it holds and that the host
makes one read at a time, and checks:

* that every host read is answered once within 32 cycles;
* that the buffer, the solved flag and the subband size change only with
  ``evt_cal_done``, and ``evt_cal_done`` only after a completed solve;
* that the response RAM is never written during the precompute;
* that no run is armed while a solve waits, and that a waiting solve starts
  no earlier than the previous solve's buffer switch;
* that ``run_waiting`` hands over to ``pending_q`` in one edge, and that
  BUSY falls only after the solve of a completed run has started;
* that a skipped symbol is reported only with ``reg_cal_enable`` set and no
  run armed in the cycle of its first RE;
* that the ``evt_cal_sat`` pulses form one burst that begins with
  ``evt_cal_done``;
* that a failed solve has written no correction, switches no buffer and
  ends, that it sets the bit of its cause (``NO_ANCHOR`` or ``SILENT_REF``)
  and clears the other with every antenna flagged and none saturated, that a
  completed solve clears both, and that neither changes otherwise;
* that the valid bits, the flagged and saturated antennas and the excluded
  pairs change only when a solve ends;
* that the stale antennas change only with ``evt_cal_done``, are all
  flagged, and come from inputs that held in the cycle before the switch.

``esm_cal_run_chk`` checks that the broadcast does not change while a
calibration symbol is in flight, except that a change of ``CAL_CTRL`` may
send it idle, that a run is armed only at ``p = 0``, that
``p`` changes only at the end of a symbol, a change of ``CAL_CTRL`` or a
datapath reset, that it never passes ``4 G - 1``, that a run is disarmed only
when it completes, ``ENABLE`` is clear, ``CAL_CTRL`` changes or a datapath
reset comes, that ``SKIPPED`` is set by every skip, cleared by every clear
without a skip and changes in no other cycle, and that a readback request
rises only after a cycle in which the precompute did not hold the response
RAM. Its cover point ``cover_guard_holds`` marks a request that the guard
holds. ``esm_cal_solve_chk``
checks that the solve's copies of the valid bits, the row exponents and the
five descriptor fields do not change while it runs, and that a solve
without an anchor fails only at the end of the first precompute and a silent
one only at the end of the last. ``esm_cal_cor_chk``
checks that the writer never writes the current buffer or a buffer that the
export holds or reads, and that the solve offers no correction while the
buffer switch is due, since the unit forms the switch without that write.
``esm_cal_pre_chk`` checks that the precompute's copy of the reference
equals the solve's while the precompute runs, and compares the silent flag
at the end of each precompute with its own search of the Q RAM writes for a
nonzero reference entry in a row of ``P``. ``esm_cal_sweep_chk`` checks
that no row is in the pipeline while the rows are scaled by ``alpha``, that
``alpha`` arrives only while the sweep waits for it, and that it arrives
within 64 cycles of that wait's start.

Tests
-----

You run the unit tests with ``make test TESTS='^cal_'``. The testbench
``dv/unit/cal/tb_esm_cal.sv`` plays calibration symbols of
a few REs, answers every readback request as the readback multiplexer would
(a grant after a random wait, then the words in slice order with random gaps
in which words of another kind pass), reads the whole calibration window
through the host port and reads a whole correction buffer at the export port,
one read per cycle, after reset, after every solve and after a final hard
reset. Between these it reads random correction and valid words through the
host port while runs and solves go on, and each answer is compared with the
state after the number of solves finished at the time. ``gen_cal.py`` makes
the responses from per-antenna transmit and receive chains (each within
``+-6`` dB, the reference's included), a symmetric Rayleigh coupling of unit
mean power per pair, noise, masked antennas, buffers read back with the ok
flag clear, and random data in the transmitting group's own words and in
failed buffers. ``check_cal.py`` compares every window word, every export
read and the numbers of skip and saturation events with ``cal_model.py``, the
bit-true model written from this document. It checks the corrections of every
unflagged antenna against a float64 solve with the same start, the same
sweeps and the same common-mode corrections, which tests the numerics, and
it reports their distance from the converged float64 solution.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Content
   * - ``cal_basic_s1``
     - three runs, two subbands, the default sweeps (``D_CAL.SWEEPS`` = 0)
       and then eight, reference 9; run 2 with a whole group read back as
       failed (flagged antennas keep the previous correction); run 3 with the
       pair of group 9 and the reference's slice failed, so group 9 starts in
       phase 2; the export holds run 1's buffer through runs 2 and 3, so run
       3's solve waits for the release
   * - ``cal_ref0_clear_s2``
     - reference 0, eight subbands, three sweeps: a run abandoned by a
       datapath reset, a complete run, a solve abandoned by a datapath reset
       during its sweeps, a run abandoned by clearing ``ENABLE``, and a
       complete run with a whole group failed, whose flagged antennas must
       show the first solve's corrections
   * - ``cal_half_groups_s3``
     - eight groups (the other 32 antennas flagged), one subband, 15
       sweeps, large exponents
   * - ``cal_basic_vl_s4``
     - the first case with another seed, in Verilator
   * - ``cal_random_init_s6``
     - the eight-group case with another seed, the unit started from a
       random two-state initial state
   * - ``cal_model_scan``
     - the model alone, after the default sweeps, against the converged
       float64 solution on 12 random settings from 10 to 35 dB SNR with one
       masked antenna and the reference in group 0 or another group (see
       Accuracy)
   * - ``cal_back_to_back_s5``
     - symbols 4,400 cycles apart: a run of 16 groups with eight subbands
       and 15 sweeps, then runs of one and two groups; the second run's
       solve waits for the first and then fails, because one group gives no
       valid pair. Three calibration symbols of the third run arrive while
       that solve waits and must be skipped and counted, and so must every
       one up to the first position 0 after the waiting solve started, where
       the run arms. The third solve flags antennas that the first solve
       computed against another reference, so ``CAL_STALE0`` and
       ``CAL_STALE1`` are set
   * - ``cal_saturate_s7``
     - two runs with the transmit chain of antenna 21 raised by 60 dB, so its
       corrections saturate: the saturated bits, the ``evt_cal_sat`` count
       and the window must match the model (the accuracy is only reported).
       In the second run groups 3 and 4 pair only with each other, so their
       phase-2 start set is empty and they start at 1
   * - ``cal_common_mode_s8``
     - four runs of a few antennas with chosen responses, one for each
       corner branch of the common-mode correction: a zero denominator, a
       saturated ``alpha``, a saturated ``v_i`` and a clamped shift of
       ``alpha``. The checker requires the model to take the branch, and for
       the first three that the branch decides some correction
   * - ``cal_common_mode_vl``
     - the same case with another seed, in Verilator with line and branch
       coverage
   * - ``cal_no_anchor_s9``
     - a reference in a group that does not transmit (``GROUPS`` = 8) and a
       reference whose group is read back failed: both solves fail with
       ``NO_ANCHOR`` and keep the current buffer, then a completed solve
       clears ``NO_ANCHOR``
   * - ``cal_fields_s10``
     - the next run's symbols, with another reference, mask, sweeps, ``S``
       and ``SB_PRBS``, arrive while a solve of eight subbands and 15 sweeps
       runs, and that solve's result is read while the run plays
   * - ``cal_position_s11``
     - a run requested while a solve waits, whose solve ends inside a group
       cycle, so the symbols up to the next position 0 are skipped and the
       run then takes its groups in order
   * - ``cal_control_s12``
     - a datapath reset shortly before ``CAL_DONE`` of a solve with
       saturated corrections (none counted), a datapath reset right after
       ``CAL_DONE`` (all counted), a write of ``CAL_CTRL`` at position 4
       (run abandoned), ``ENABLE`` set by a write in the cycle of a symbol's
       first RE (the symbol skipped, the run armed at position 0 after it),
       and a flagged antenna that keeps a correction of another reference
       (``CAL_STALE1``)
   * - ``cal_guard_s13``
     - symbols 3,316 cycles apart, shorter than real symbols: the second run
       arms as the first run's eight-subband solve starts, and its first
       readback request must wait for the end of that precompute
   * - ``cal_silent_ref_s14``
     - five runs: a completed solve, a reference silent in both subbands,
       a reference whose group does not transmit (``NO_ANCHOR``), a
       reference silent in subband 1 only, and a completed solve that
       clears both cause bits. Each failed solve sets its own cause bit,
       clears the other and keeps the current buffer

Limits
------

* A run that ends while the previous solve is still sweeping waits, and no
  run is armed meanwhile. With runs of one group, eight subbands and many
  sweeps, calibration symbols are therefore skipped, each one counted and
  setting ``CAL_EVENTS.SKIPPED``, and a run is armed only at the next
  ``p = 0``, so up to ``4 G - 1`` further symbols are skipped after the wait.
* A run whose last readback or solve start comes after the next symbol's
  first RE loses the whole following group cycle. No test measures how close
  back-to-back runs at real symbol spacing come to this.
* A solve without an anchor holds the response RAM for the precompute of
  subband 0 before it fails, and a solve with a silent reference for the
  precompute of every subband, which only delays a readback through the
  guard.
* A flagged antenna keeps its corrections unscaled when the reference
  changes. They are reported in ``CAL_STALE0`` and ``CAL_STALE1``
  (``cal_back_to_back_s5`` and ``cal_control_s12``).
* The export must lock a buffer before it reads it and must lock only the
  current buffer. The writer checks the lock before every write, but a lock
  taken on the target buffer after its writing began would see a partly
  written buffer.
* The row exponent ``X`` includes directions whose reverse is invalid and
  masked transmitters (see Accuracy).
* A read-back exponent above 63 is clamped to 63. The accumulation sums have
  at most 64 bits, so the exponent stays below 41.
* A subband count of 0 is taken as 1 and one above 8 as 8. The commit check
  rejects both.
* Each correction entry takes two cycles to write (four for a flagged
  antenna), which the schedule above includes.
* The start scale ``t_i`` is clamped to 0, so a phase-2 row whose start
  denominator is more than about ``2^24`` below its full denominator gets a
  start that is too small. The sweeps then correct it.
* A saturation during an early sweep marks the correction as saturated even
  when later sweeps bring ``b`` back into range.
