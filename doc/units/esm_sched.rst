esm_sched: slot scheduler
=========================

The slot scheduler owns the central timeline. It turns every accepted
``slot_strobe`` into fourteen symbol windows for the ingest units, issues the
readout of every symbol as a stream of tagged REs to the sixteen demappers,
announces every data PRB to the matched filters and the detection engine
ahead of time, tells the combining network which tag to expect on the link in
every cycle, and fills the gaps between readouts with backlog REs from the RE
buffer. It contains no datapath. Every output depends only on the descriptor,
the strobe, the LDL^H ready count and the backlog credits, never on sample
data.

The module is ``esm_sched`` in ``rtl/sched/``. It is built from these
sub-modules:

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Module
     - Contents
   * - ``esm_sched_timeline``
     - strobe acceptance, symbol windows, symbol classification, readout
       records
   * - ``esm_sched_launch``
     - record queue, readout windows, PRB launches, PRB table reads,
       prefetch, backlog gating
   * - ``esm_sched_backlog``
     - RE buffer regions, backlog order, ready counts, credits, discards
   * - ``esm_sched_issue``
     - RE issue, pilot RAM reads, RE control
   * - ``esm_sched_link``
     - expected link words
   * - ``esm_sched_bank``
     - retiring bank release from the busy bits of every reader
   * - ``esm_sched_queue``
     - small FIFO with a synchronous clear

Ports
-----

Every port of ``ports.md`` is present with the widths of the include files.
"Pulse" means high for one cycle.

.. list-table::
   :header-rows: 1
   :widths: 30 8 16 46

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
     - synchronous clear of all control state while high
   * - ``slot_strobe``, ``slot_number``
     - in
     - 1, ``SLOT_W``
     - slot strobe and its slot number
   * - ``reg_desc0``, ``reg_desc1``
     - in
     - ``DESC_W``
     - descriptor banks
   * - ``reg_active_bank``, ``reg_swap``
     - in
     - 1
     - active bank, swap pulse
   * - ``reg_intake_stop``
     - in
     - 1
     - no new timeline starts while high
   * - ``slice_dbank_busy``, ``ldl_dbank_busy``, ``cal_dbank_busy``
     - in
     - 2 each
     - descriptor banks held by the slices (OR of all sixteen, registered
       in ``esm_top``), the LDL^H engine and the calibration unit, one bit
       per bank
   * - ``sch_bank_release``, ``sch_release_bank``
     - out
     - 1
     - pulse, and the bank it returns to software
   * - ``sch_prb_rd_en``, ``sch_prb_rd_bank``, ``sch_prb_rd_addr``
     - out
     - 1, 1, ``PRB_W``
     - PRB table read, ``reg_prb_rd_data`` expected one cycle later
   * - ``reg_prb_rd_data``
     - in
     - 32
     - PRB table entry (mask 15:0, boundaries 31:16)
   * - ``sch_pilot_rd_en``, ``sch_pilot_rd_bank``, ``sch_pilot_rd_page``,
       ``sch_pilot_rd_addr``
     - out
     - 1, 1, ``DESC_PAGE_W``, ``RE_W``
     - pilot RAM read, ``reg_pilot_rd_data`` expected one cycle later
   * - ``reg_pilot_rd_data``
     - in
     - ``PILOT_W``
     - pilot value
   * - ``sch_sym_valid``, ``sch_sym_num``, ``sch_sym_slot``, ``sch_sym_cp``,
       ``sch_sym_size``, ``sch_sym_cadence``, ``sch_sym_dbank``,
       ``sch_sym_type``
     - out
     - 1, ``SYM_W``, ``SLOT_W``, ``CP_W``, ``FFT_SIZE_W``, ``CADENCE_W``,
       1, ``SYMT_W``
     - symbol window pulse and the symbol's parameters
   * - ``sch_re_valid``, ``sch_re_tag``, ``sch_re_ctl``
     - out
     - 1, ``TAG_W``, ``RECTL_W``
     - RE issue
   * - ``sch_pf_valid``, ``sch_pf_tag``
     - out
     - 1, ``TAG_W``
     - prefetch of a data PRB
   * - ``sch_cmb_valid``, ``sch_cmb_tag``, ``sch_cmb_part``,
       ``sch_cmb_mask``
     - out
     - 1, ``TAG_W``, ``LINK_PART_W``, ``NUM_LAYERS``
     - expected link word
   * - ``ldl_ready_bank``, ``ldl_ready_count``
     - in
     - 1, ``PRB_W+1``
     - factor bank being written and its count of written PRBs
   * - ``det_bl_credit``
     - in
     - 1
     - one backlog queue entry freed
   * - ``evt_strobe_err``, ``evt_backlog_discard``
     - out
     - 1
     - event pulses
   * - ``sch_slot_ready``
     - out
     - 1
     - high while no slot timeline runs, so that a ``slot_strobe`` outside
       intake stop would start one

Every output is driven from a register, and no input reaches an output
through logic. Nothing is reset to a value other than idle, so all outputs
but ``sch_slot_ready`` are low or zero while ``rst_n`` is asserted and while
``reg_dp_clear`` is high. ``sch_slot_ready`` is high in both cases, because
no timeline runs.

The register file swaps the descriptor banks in the cycle of the strobe that
starts a slot, and the scheduler reads ``reg_active_bank`` one cycle later.
Both units form the accept from the same three terms:

.. code-block:: verilog

   slot_strobe && sch_slot_ready && !reg_intake_stop

The register file takes ``slot_strobe`` from the block input, not from the
scheduler, so an early strobe and a strobe during intake stop leave the banks
alone. ``sch_slot_ready`` is a register of its own, kept as the complement of
the timeline's running state, so ``slot_strobe`` passes through a single gate
before the timeline registers. ``reg_intake_stop`` arrives from a decode of
the register file's datapath reset state.

Timeline
--------

A strobe is accepted when no slot timeline is running and
``reg_intake_stop`` is low. A timeline runs from the accepting strobe until
``SLOT_START_DELAY`` cycles before the end of its slot (``t0 + S_14``), so a
strobe is accepted exactly when the new slot's first sample would not come
before the current slot's end. A strobe that arrives while a timeline runs is
early: it is ignored and ``evt_strobe_err`` pulses in the next cycle. Note
that this is later than the specification's wording ("before ``T_13``"),
which would reject the strobe of every back-to-back slot, because that strobe
comes ``SLOT_START_DELAY`` cycles before the slot end and ``T_13`` is only
``c`` cycles before it. A
strobe while ``reg_intake_stop`` is high and no timeline runs is ignored and
not counted.

The scheduler samples ``slot_number`` with the accepted strobe and
``reg_active_bank`` one cycle later, so it works whether the register file
updates the active bank in the strobe cycle or one cycle after it. The
sampled bank is the slot's descriptor bank (``dbank``). From that bank it
takes the FFT size (``N``), the cadence ``c``, ``n_PRB``, ``first_bin``,
``comb4``, the CP table, the symbol type table and the pilot page table, and
keeps them for the whole slot.

With the strobe in cycle ``ts`` and ``t0 = ts + SLOT_START_DELAY``, the
timeline uses the formulas of the specification:

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Quantity
     - Cycle
   * - symbol length ``len_s``
     - ``c * 4 * (CP_s + N)``
   * - window pulse of symbol ``s`` (``sch_sym_valid``)
     - ``t0 + S_s``, with ``S_s`` the sum of ``len_k`` for ``k < s``
   * - ``T_s``
     - ``t0 + S_s + len_s - c``
   * - readout start ``RS_s`` (issue of RE 0)
     - ``T_s + R_N``, ``R_N`` = ``READOUT_OFFSET_<N>``
   * - issue of RE ``k``
     - ``RS_s + 2k``, ``k = 0 .. 12 n_PRB - 1``

A window pulse is given for all fourteen symbols, empty ones included, with
the symbol's CP length, FFT size, cadence, descriptor bank and type-table
entry. The readout of a symbol is scheduled when its window pulse is given,
so every readout is known at least ``R_N`` cycles before it starts. Readouts
of one slot may run after the next slot's strobe has been accepted, because
each readout carries its own copy of the slot's parameters.

Symbol classification
~~~~~~~~~~~~~~~~~~~~~

Each symbol gets a tag kind from the slot's symbol type table when its window
pulse is given. Pilot symbols form occasions. A pilot symbol that follows a
``PILOT_FIRST`` symbol is ``PILOT_LAST`` of the same occasion. Otherwise it
starts a new occasion, and it is ``PILOT_FIRST`` if the next symbol of the
slot is also a pilot symbol and ``PILOT_LAST`` if not. Pilot symbols
therefore pair from the lowest symbol up.

You should read the data rule with care, because it differs from the
specification's RE schedule table for slots without an occasion:

* If the slot has at least one occasion, a data symbol before the slot's
  first occasion is ``PRE_PILOT``. The first one goes to RE buffer region 0,
  the second to region 1 and the third to region 2. A fourth is not read
  out (the commit check excludes it). A data symbol after an occasion of the
  slot is ``LIVE`` against the latest occasion.
* If the slot has no occasion, every data symbol is ``LIVE`` against the
  latest occasion of an earlier slot. The detection engine drops it when
  that factor is not valid.

Calibration symbols are ``CAL``. Empty symbols are not read out.

Every occasion toggles the ``hbank`` bit, across slots too. The first
occasion after reset or after a datapath clear uses ``hbank`` 0. The tag's
``hbank`` bit is the occasion's bank for pilot symbols, the latest occasion's
bank for ``LIVE`` and ``CAL`` symbols, and the bank of the slot's first
occasion for ``PRE_PILOT`` symbols (and their backlog).

RE issue
--------

A readout issues RE ``k`` of the symbol in cycle ``RS_s + 2k``. The tag and
the RE control are:

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Field
     - Value
   * - tag ``sc``, ``prb``
     - ``k % 12``, ``k / 12``
   * - tag ``sym``, ``slot``, ``dbank``
     - symbol number, slot number of its strobe, descriptor bank of its slot
   * - tag ``kind``, ``hbank``
     - from the classification above
   * - ctl RE index
     - ``k``
   * - ctl bin
     - ``first_bin + k`` (12 bits)
   * - ctl pilot
     - pilot RAM entry ``k`` of the symbol's page (pilot page table entry
       ``s``) in bank ``dbank`` for ``PILOT_FIRST``, ``PILOT_LAST`` and
       ``CAL``, zero otherwise
   * - ctl comb position
     - ``k % 4`` with ``comb4`` set, ``k % 2`` otherwise
   * - ctl mask, boundary
     - bits 15:0 and 31:16 of the PRB table entry of PRB ``k / 12`` in bank
       ``dbank``
   * - ctl region
     - the RE buffer region for ``PRE_PILOT`` and ``BACKLOG``, zero otherwise
   * - ctl PRB first, PRB last
     - ``k % 12 = 0``, ``k % 12 = 11``
   * - ctl symbol last
     - ``k = 12 n_PRB - 1``

Internally every PRB is launched ``LAT_PREFETCH`` cycles before the issue of
its first RE. In the launch cycle the PRB table entry is read, and for a
``LIVE`` or ``BACKLOG`` PRB ``sch_pf_valid`` pulses with the tag of the PRB's
first RE. Every PRB of such a symbol gets a prefetch, empty masks included.
The pilot RAM is read two cycles before each RE of a pilot or calibration
symbol is issued. Launches are at least one PRB period (24 cycles) apart and
REs at least two cycles apart, so the scheduler uses each table RAM at most
one cycle in two.

Expected link words
-------------------

For every ``LIVE`` or ``BACKLOG`` RE issued in cycle ``t``, ``sch_cmb_valid``
is high in cycles ``t + LAT_DMP + LAT_MF_RE + p`` for ``p = 0, 1`` with the
RE's tag, ``sch_cmb_part = p`` and the PRB mask. For every PRB of a
``PILOT_LAST`` symbol whose first RE is issued in cycle ``t1``, it is high in
cycles ``t1 + LAT_DMP + LAT_CHE_H + LAT_MF_GRAM + p`` for ``p = 0 .. 16``
with that RE's tag changed to kind ``GRAM`` (its ``sc`` is already 0),
``sch_cmb_part = p`` and the PRB mask. In every other cycle
``sch_cmb_valid`` is low and the other fields are zero.

Windows and backlog
-------------------

A readout window is the issue period of a readout, from ``RS_s`` to
``RS_s + 24 n_PRB - 1``. Windows of ``PILOT_LAST`` symbols extend to the last
Gram word on the link, ``E = RS_s + 24 (n_PRB - 1) + LAT_DMP + LAT_CHE_H +
LAT_MF_GRAM + GRAM_CYCLES`` (exclusive), and windows of ``CAL`` symbols end at
``E = RS_s + 24 n_PRB``. Every readout is a window for the backlog, because
the RE issue port is shared, and the pilot-first and pre-pilot readouts are
windows too.

The backlog is issued one PRB at a time. A backlog PRB launched in cycle
``L`` issues its REs in cycles ``L + 24 + 2j``, ``j = 0 .. 11``, in
subcarrier order, exactly like a timeline PRB. A backlog PRB may be launched
in cycle ``L`` only if all of these hold:

* no readout window is running, and ``L + LAT_PREFETCH`` is at or after the
  end of the last window (``RS_s + 24 n_PRB``), and for a ``PILOT_LAST`` or
  ``CAL`` window at or after ``E + BACKLOG_GUARD``;
* the next scheduled readout starts late enough that the last backlog issue
  leaves one PRB period plus the prefetch lead free before it:
  ``L + 2 LAT_PREFETCH + 2 PRB_PERIOD <= RS`` of that readout;
* at least 24 cycles have passed since the previous backlog launch;
* the oldest pending region's PRB index ``P`` is below the ready count of
  its ``hbank`` (see below), and that region's occasion has started;
* the credit counter is at least 12.

Regions are served symbol by symbol, oldest region first (in the order in
which their pre-pilot readouts started), each in PRB order from PRB 0 to
``n_PRB - 1``. A backlog RE carries kind ``BACKLOG``, the original symbol,
slot, ``dbank`` and ``hbank`` in its tag, its region in the control, and the
control fields of the table above (pilot zero).

Ready count
~~~~~~~~~~~

The scheduler keeps one ready count per factor bank. When the readout of a
``PILOT_LAST`` symbol with ``hbank`` ``b`` is launched, the count of bank
``b`` is set to zero and blocked. It is unblocked in the first cycle in which
``ldl_ready_bank = b`` and ``ldl_ready_count = 0``, which the LDL^H engine
shows when the first Gram word of the new occasion arrives. While unblocked,
the count follows ``ldl_ready_count`` in every cycle in which
``ldl_ready_bank = b``, and keeps its value otherwise. A region's backlog may
only be issued after its own occasion's ``PILOT_LAST`` readout has been
launched (the region is armed then).

Credits
~~~~~~~

The credit counter starts at ``BACKLOG_QUEUE_DEPTH`` (160), drops by 12 one
cycle after the launch of a backlog PRB whose mask is not empty, and rises by
one with every ``det_bl_credit`` pulse. A PRB with an empty mask consumes no
credit, because the detection engine makes no beat for it.

Discards
~~~~~~~~

A region's backlog is discarded in two cases, and ``evt_backlog_discard``
pulses once for each discarded symbol:

* the readout of a new ``PRE_PILOT`` symbol into the region is launched
  while PRBs of the region's previous symbol are still unissued;
* the readout of a ``PILOT_LAST`` symbol with ``hbank`` ``b`` is launched
  while an armed region of the same ``hbank`` still holds unissued PRBs
  (its factor and H bank are about to be rewritten).

When several symbols are discarded in one cycle the pulses follow on
consecutive cycles. A datapath clear drops every region without counting.

The second case is what keeps backlog from reading a rewritten bank. The
discard happens when the pilot readout is launched, before its first pilot
RE, and the backlog launch rules keep the last backlog RE ahead of that
readout. The estimator writes the new H at least ``LAT_DMP + LAT_CHE_H``
cycles after the first pilot RE, and the LDL^H engine starts the new
occasion at least ``LAT_DMP + LAT_CHE_H + LAT_MF_GRAM + LAT_CMB`` (176)
cycles after it. A backlog RE reaches the detection engine
``LAT_DMP + LAT_MF_RE + LAT_CMB`` (24) cycles after its issue, and its factor
is prefetched before that.

Bank release
------------

When ``reg_swap`` pulses, the bank that was active becomes retiring. It is
released when no unit holds it any more. Every unit that reads descriptor
fields by the bank bit of a symbol, an RE or a link word reports a busy bit
per bank, high while it holds a work item, a pipeline stage or a pending
request that will still read that bank:

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Reader
     - Busy while
   * - timeline
     - a slot timeline of the bank runs
   * - launch
     - a readout record or window of the bank is pending or running
       (including the ``PILOT_LAST`` and ``CAL`` extension and guard), or a
       PRB launch of the bank is in flight
   * - backlog
     - a region of the bank holds unissued backlog
   * - issue
     - a symbol of the bank is being issued, and in the cycle of each RE
   * - link
     - an expected RE or Gram word of the bank is queued or being driven,
       and for ``LAT_CMB`` (10) cycles after the last one, until the
       combining network has passed it to the LDL^H engine
   * - slices (``esm_slice_bank``)
     - for ``PORT_SKEW_MAX + 4`` (68) cycles after a symbol window of the
       bank, in which ingest takes the gains and the antenna mask, for
       ``LAT_DMP + 4`` (10) cycles after an RE of the bank, in which the
       calibration accumulator takes its fields at the demapper output, and
       for ``LAT_DMP + LAT_CHE_H + 16`` (166) cycles after a pilot RE of the
       bank, in which the estimator takes its fields; also in the cycle
       after a demapper pilot output or an estimator H word of the bank is
       valid (a registered bit, which the spans already cover)
   * - LDL^H engine
     - a Gram word of the bank arrives (the normalizer copies the fields)
   * - calibration unit
     - a calibration RE of the bank is issued (the run copies the fields)

The detection engine, the SINR unit and the export unit read no descriptor
field. The busy bits of the units outside the scheduler are registered once
in ``esm_sched_bank``. The OR of the sixteen slices' bits is registered
before that in ``esm_top``, so that no path runs from one unit through the
top level's logic into another, and the slices' bits reach the release
decision two cycles late. The lag cannot miss a read. A slice raises its bit
in the cycle after a symbol window or an RE of the bank, and the scheduler's
own bits hold the bank for far longer than two cycles after each of them:
the timeline for at least the rest of the symbol, the launch window for
more than 100 cycles after its last RE, and the link for an RE word until
the combining network has passed it on. The LDL^H engine and the
calibration unit raise their bits no later than the cycle in which the
previous unit of the chain drops its own, so their one-cycle lag cannot
miss a read either. ``sch_bank_release`` pulses with ``sch_release_bank``
set to the retiring bank three cycles after the last busy bit of the slices
drops, two cycles after that of the LDL^H engine or the calibration unit,
or one cycle after the scheduler's own last busy bit drops. A datapath
clear forgets the retiring bank, because the register file releases it
itself.

Without backlog, the scheduler alone releases the retiring bank 27 cycles
after the last RE of its last symbol (``sched_release``). The last RE word
reaches the link 15 cycles after the RE, the combining network passes it on
10 cycles later, and the release takes two more. In the block the slices'
spans add to this when the last symbol is a pilot symbol.

Numerics
--------

The scheduler has no arithmetic datapath. Its only arithmetic is on cycle
counts and indices, all exact integers:

* the time base is a free-running 20-bit cycle counter, compared only for
  equality or as a signed 20-bit difference, which is exact because no
  scheduled event lies more than 2^19 cycles ahead;
* ``len_s`` is ``(CP_s + N)`` shifted left by ``2 + log2 c``;
* ``12 k`` is formed as ``8 k + 4 k``, bins wrap at 12 bits;
* the ready count and the credit counter are exact counters.

Fixed latencies
---------------

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - From
     - To
   * - accepted strobe in cycle ``ts``
     - symbol 0 window pulse in cycle ``ts + 128``
   * - early strobe in cycle ``t``
     - ``evt_strobe_err`` in cycle ``t + 1``
   * - PRB launch (prefetch, PRB table read) in cycle ``L``
     - first RE issue in ``L + LAT_PREFETCH``
   * - pilot RAM read in cycle ``t``
     - RE issue in ``t + 2``
   * - RE issue in cycle ``t``
     - RE link words in ``t + 14`` and ``t + 15``
   * - first ``PILOT_LAST`` RE of a PRB in cycle ``t1``
     - Gram link words in ``t1 + 166`` to ``t1 + 182``

Limits
------

The design assumes, and the register file's commit check guarantees, that
the readout of a symbol ends before the next readout starts and that at most
three data symbols precede the first occasion. ``LAT_PREFETCH`` must be at
least 4 and at most ``PRB_PERIOD``. The record queue holds four readouts and
the link queues eight words each, which covers every legal descriptor; the
bound checker flags an overflow.

Verification
------------

The bound checker ``dv/checkers/esm_sched_chk.sv`` asserts that no two REs
are issued in consecutive cycles, that RE and Gram words are never expected
on the link in the same cycle, that no backlog RE is issued inside a window,
within ``PRB_PERIOD + LAT_PREFETCH`` cycles before one or within
``BACKLOG_GUARD`` cycles after a ``PILOT_LAST`` or ``CAL`` window, that the
table RAMs are read at most one cycle in two, that the credit counter stays
in range and that no internal queue overflows. It also asserts that
the timeline accepts a strobe only outside intake stop, that every such
strobe either is accepted or pulses ``evt_strobe_err``, that
``sch_slot_ready`` is high exactly while no timeline runs, and that the
timeline's accept equals ``slot_strobe && sch_slot_ready && !reg_intake_stop``,
the accept of the register file.

The checker ``dv/checkers/esm_dbank_chk.sv`` asserts that only the retiring
bank is released, never while a busy bit of it was high, and that after a
release (or a datapath reset) no busy bit of that bank rises and no table
read, symbol window, RE, prefetch or expected link word names it until a
swap makes it active again. It prints the cycles from the last RE of each
released bank to its release. ``dv/checkers/esm_slice_bank_chk.sv`` asserts
that every demapper pilot output of a bank falls inside the RE span of
``esm_slice_bank`` and every estimator H word inside its pilot span, which
checks the spans against the real pipeline.
``dv/checkers/esm_slice_release_chk.sv``, bound to ``esm_top``, asserts on
the OR of the slices' bits before its register that a released bank is low
in the cycle of its release and in the two cycles before, which the
two-cycle lag leaves to the scheduler's own bits, and that it stays low
until the bank is active again.

``dv/checkers/esm_hbank_chk.sv``, bound to ``esm_top``, keeps per H and
factor bank the slot of the occasion it holds, taken from the first
``PILOT_LAST`` RE (H bank) and the first Gram word of PRB 0 (factor bank).
It asserts that every backlog RE, backlog prefetch and backlog RE word at
the detection engine belongs to the slot of the occasion that its bank holds
at that moment, that the SINR unit counts a drop in the cycle after the
LDL^H engine starts an occasion in a bank whose earlier occasion it has not
finished (``sinr_hbank_busy``), and that the export unit raises no request
for a PRB of a bank whose pilot REs of the new occasion have already passed
that PRB. At the end of a simulation it prints how many cases each of these
saw.

The unit test in ``dv/unit/sched/`` drives the scheduler with a behavioural
stand-in for the register file (descriptor buses, PRB table, pilot RAM with
the value ``{bank, page, address}`` pattern of the test script), a stand-in
for the LDL^H ready count (count reset by the first expected Gram word of an
occasion, then one PRB every ``R`` cycles after a delay) and for the backlog
queue of the detection engine (beats leave at a programmable rate, with
hold-off periods). The testbench checks the protocol rules in every cycle
and logs every output. A Python script computes the expected symbol windows,
RE issues, prefetches and link words of every timeline symbol from the
formulas above, independently of the RTL, and compares them cycle by cycle.
For the backlog it checks the content and order of every backlog RE, the
prefetch lead and link words of each, the ready-count and credit gating, the
window rules and the number of discards. It also checks the early strobes
and that no released bank is used before it becomes active again. For every
swap it checks that the retiring bank is released exactly two cycles after
the last busy bit that the testbench drives for it drops, or 12 cycles after
the last link word of the bank, whichever is later, and never while the
testbench holds it, and that a bank released by a datapath reset is not
released again. It also compares the cycles of the accepts, formed from
``slot_strobe``, ``sch_slot_ready`` and ``reg_intake_stop`` as the register
file forms them, with the strobes that the script accepts.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Scenario
   * - ``sched_timeline``
     - nine slots covering 1024, 2048 and 4096 points at cadences 1, 2 and
       4, random CP, symbol type and pilot page tables, random PRB tables
       with empty masks, bank swaps and early strobes
   * - ``sched_backlog``, ``sched_backlog_seed7``
     - nine 1024-point slots with up to three pre-pilot symbols, one- and
       two-symbol occasions, a slot without an occasion, calibration
       symbols, sink hold-offs that exhaust the credits, an occasion whose
       factor never becomes ready (one discard), and a strobe swallowed by
       ``reg_intake_stop``
   * - ``sched_clear``
     - six 1024-point slots at cadence 1 and 2 without pre-pilot symbols,
       two of them cut by a datapath reset (intake stop, 16 cycles of
       ``reg_dp_clear``) in mid-slot, each followed by a new strobe
   * - ``sched_release``
     - seven 1024-point slots without pre-pilot symbols, in which the
       testbench holds the retiring bank busy from the slices, the LDL^H
       engine or the calibration unit for up to 7,100 cycles after the swap,
       past the readout of the bank, holds the new active bank busy for
       9,000 cycles, and cuts one slot by a datapath reset while the
       retiring bank is held

The test ``sched_regs_early_strobe`` connects the scheduler to the register
file through ``sch_slot_ready`` and the shared ``slot_strobe``, and
programs both banks from the register list of ``top_one_symbol`` over
AXI4-Lite. It commits the second bank while
the first slot runs, gives an early strobe in mid-slot and then the
back-to-back strobe. It expects the early strobe to be refused and counted
with the committed shadow kept, the back-to-back strobe to swap, and every
symbol window to carry the bank that BANK_STATUS reports active. An
assertion in its testbench checks in every cycle that the accept inside the
scheduler and the accept inside the register file agree.

For a datapath clear in input cycle ``C`` the script expects every output
of the cut slot up to and including cycle ``C`` and none after it, the next
accepted strobe to start a timeline whose first occasion uses ``hbank`` 0,
and no early strobe for a strobe that follows the clear. The testbench also
checks that the timeline is idle in the cycle after the clear and lets the
register file stand-in release the retiring bank at the end of the clear.
