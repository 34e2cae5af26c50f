esm_regs: register file
=======================

The register file is the AXI4-Lite slave of the block. It holds the two
descriptor banks with their PRB tables and pilot pages, swaps the banks at
slot strobes, checks every commit, counts the datapath events, raises the
interrupt and runs the datapath reset sequence. The register map, the bank
states and the outcome of every collision are part of the interface document
(section "Registers"). This document covers the structure, the cycle timing
and the arithmetic of the commit check.

Structure
---------

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Module
     - Contents
   * - ``esm_regs``
     - AXI4-Lite ready and valid signals, bank events and the instances below
   * - ``esm_regs_bank``
     - bank state machine, commit result, swap strobe and datapath reset
       sequence
   * - ``esm_regs_write``
     - AXI4-Lite write channel: address and data hold, write address decode,
       write sequencing and response
   * - ``esm_regs_read``
     - AXI4-Lite read channel: address hold, read address decode, control
       register views, read sequencing and response
   * - ``esm_regs_desc``
     - one descriptor bank as registers, its flat bus and its read mux (two
       instances)
   * - ``esm_regs_tables``
     - the PRB table RAM and the pilot RAM of one bank, the port arbiter and
       the per-layer use counters (two instances)
   * - ``esm_regs_check``
     - the commit check pipeline
   * - ``esm_regs_compare``
     - one flag per PRB entry, set while the layer masks of the two banks
       differ there, and their reduction below ``n_PRB``
   * - ``esm_regs_events``
     - event input registers, counters, sticky status, mask and ``irq``
   * - ``esm_regs_opt``
     - calibration and export control registers, ``CAL_EVENTS.SOLVED`` and
       the comparison of a ``CAL_CTRL`` write with the held fields

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 30 8 22 40

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``, ``rst_n``
     - in
     - 1
     - clock, asynchronous active-low reset (already synchronized)
   * - ``s_axil_*``
     - 
     - 20 address, 32 data
     - AXI4-Lite slave (``awaddr``, ``awprot``, ``awvalid``, ``awready``,
       ``wdata``, ``wstrb``, ``wvalid``, ``wready``, ``bresp``, ``bvalid``,
       ``bready``, ``araddr``, ``arprot``, ``arvalid``, ``arready``,
       ``rdata``, ``rresp``, ``rvalid``, ``rready``). ``awprot`` and
       ``arprot`` are ignored.
   * - ``slot_strobe``
     - in
     - 1
     - slot strobe from the radio timing
   * - ``sch_slot_ready``
     - in
     - 1
     - registered in the scheduler: no slot timeline runs, so a strobe
       outside intake stop starts one
   * - ``reg_desc0``, ``reg_desc1``
     - out
     - ``DESC_W`` each
     - descriptor banks 0 and 1 (``esm_desc.vh``)
   * - ``reg_active_bank``
     - out
     - 1
     - active bank, already the new bank in the cycle of ``reg_swap``
   * - ``reg_swap``
     - out
     - 1
     - pulse in the cycle after a strobe at which a committed shadow became
       active
   * - ``sch_bank_release``, ``sch_release_bank``
     - in
     - 1, 1
     - pulse and bank index: the retiring bank returns to software
   * - ``sch_prb_rd_en``, ``sch_prb_rd_bank``, ``sch_prb_rd_addr``
     - in
     - 1, 1, ``PRB_W``
     - PRB table read request
   * - ``reg_prb_rd_data``
     - out
     - 32
     - PRB table entry, one cycle after the request
   * - ``sch_pilot_rd_en``, ``sch_pilot_rd_bank``, ``sch_pilot_rd_page``,
       ``sch_pilot_rd_addr``
     - in
     - 1, 1, ``DESC_PAGE_W``, ``RE_W``
     - pilot RAM read request
   * - ``reg_pilot_rd_data``
     - out
     - ``PILOT_W``
     - pilot value, one cycle after the request
   * - ``evt_misalign``, ``evt_reset_discard``
     - in
     - ``NUM_SLICES`` each
     - event pulses per slice
   * - ``evt_sat``
     - in
     - ``NUM_ANT``
     - event pulses per antenna
   * - ``evt_strobe_err`` to ``evt_cal_sat``
     - in
     - 1 each
     - the fourteen single event pulses of the interface document. The
       last two, ``evt_cal_skip`` and ``evt_cal_sat``, have no status bit
   * - ``reg_intake_stop``, ``reg_flush_req``
     - out
     - 1, 1
     - levels during the datapath reset
   * - ``det_quiet``, ``sinr_quiet``, ``exp_quiet``
     - in
     - 1 each
     - levels, the stream and memory masters are at a clean boundary
   * - ``reg_dp_clear``
     - out
     - 1
     - synchronous clear of the datapath, 16 cycles, to the scheduler
   * - ``reg_dp_clear_slice``
     - out
     - ``NUM_SLICES``
     - the same clear, one bit for each slice
   * - ``reg_dp_clear_core``
     - out
     - 1
     - the same clear, to ``esm_comb``, ``esm_ldl`` and ``esm_det``
   * - ``reg_dp_clear_option``
     - out
     - 1
     - the same clear, to ``esm_sinr``, ``esm_cal``, ``esm_rbmux`` and
       ``esm_export`` (unconnected in the base build)
   * - ``reg_cal_enable``, ``reg_exp_enable``
     - out
     - 1, 1
     - calibration and export enables (zero in the base build)
   * - ``reg_cal_ctrl_change``
     - out
     - 1
     - one pulse per write of ``CAL_CTRL`` that changes ``ENABLE`` or
       ``GROUPS``, in its apply cycle (zero in the base build)
   * - ``reg_cal_skipped_clear``
     - out
     - 1
     - one pulse per write of 1 to ``CAL_EVENTS.SKIPPED``, in its apply
       cycle (zero in the base build)
   * - ``cal_skipped``
     - in
     - 1
     - ``CAL_EVENTS.SKIPPED``, held by the calibration unit
   * - ``reg_cal_rd_en``, ``reg_cal_rd_word``
     - out
     - 1, 11
     - read of the calibration window, word ``(address - 0x08000) / 4`` of
       the 2,048-word window at ``0x08000`` to ``0x09FFC``
   * - ``reg_exp_base``, ``reg_exp_regions``
     - out
     - 32, 4
     - export ring base address and number of regions (zero in the base
       build)
   * - ``irq``
     - out
     - 1
     - level, registered OR of the masked sticky status bits

The ``reg_cal_*`` and ``reg_exp_*`` outputs are additions to the port list
of the other units. Every output except the two table read data buses and
the two calibration pulses comes straight from a register. The table buses
come from the RAM outputs through a bank and page multiplexer, so a unit that
reads them must register them first. The calibration pulses are an AND of
registers (the write state, the word index, the write data and the
registered comparison below).

AXI4-Lite channels
------------------

The write address and write data are captured in two holding registers, in
either order. ``awready`` and ``wready`` are high while their holding register
is empty, so one write is outstanding at a time. The read address has its own
holding register, and reads run independently of writes. The unit's
``rst_n`` is the synchronized reset of ``esm_top``. While it is low every
READY and VALID output is low. A register (``live_q``) rises at the first
rising edge of ``clk`` after that reset is released and enables the three
READY outputs, so a request presented while the reset is low is accepted at
the second edge after the release.

Write timing
~~~~~~~~~~~~

Let ``h`` be the cycle in which the later of the AW and W handshakes
happens. A write to a register runs as follows:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Cycle
     - Step
   * - ``h + 1``
     - decode: region, word index, access check (registered)
   * - ``h + 2``
     - apply cycle: the register takes the new value at the end of the cycle
       and a command takes effect; the response is decided
   * - ``h + 3``
     - ``bvalid`` with ``bresp``, held until ``bready``

A commit spends ``CHECK_LAT`` (8) cycles in the check after its apply cycle.
The bank becomes committed at the end of cycle ``h + 2 + CHECK_LAT`` (the
commit point) and ``bvalid`` rises one cycle later. A table RAM write that
its apply cycle accepts then waits for free RAM cycles. A PRB table write
needs three, in order: a read of the old entry in its own bank, a read of the
same entry in the other bank, and the write. A pilot write needs one.
``bvalid`` rises two cycles after the cycle of the RAM write. Every effect of
a write is complete when ``bvalid`` rises.

The register written by ``wdata`` takes the bytes whose ``wstrb`` bit is set
and keeps the others. For a command or write-one-to-clear register the
effective data is ``wdata`` with the unstrobed bytes zeroed. A table RAM
write needs ``wstrb`` = ``1111`` and gets SLVERR otherwise.

Read timing
~~~~~~~~~~~

With the AR handshake in cycle ``a``, the address is decoded and the window
resolved to a bank in ``a + 1``, the register value is sampled at the end of
``a + 2``, and ``rvalid`` rises in ``a + 4``. A read of a table RAM asks for
its RAM from cycle ``a + 3`` and gets it in the first cycle ``g`` in which the
scheduler does not read that bank's table and no host write uses it (a PRB
table write reads the PRB table of the active bank once), and ``rvalid``
rises in ``g + 2``. A read that samples a register in the apply
cycle of a write to it returns the old value.

Descriptor banks
----------------

Each bank holds every field of ``esm_desc.vh`` as a register, wired
directly to ``reg_desc0`` or ``reg_desc1``. The shadow window always addresses
the bank that is not active, and the active window the active one. The bank
state machine has one bit for the active bank and a two-bit state for the
other bank (writable, committed, retiring).

A strobe is accepted when ``slot_strobe`` and ``sch_slot_ready`` are both
high and no datapath reset is running (``reg_intake_stop`` low). The
scheduler starts its slot timeline on the same three terms, so both units
see the same accepted strobes. At an accepted strobe the shadow bank swaps in
when it is committed, or when a commit reaches its commit point in that
cycle. The bank state changes at the end of the strobe cycle: the old active bank becomes retiring and the
next request is judged against the new state. ``reg_swap`` pulses and
``reg_active_bank`` shows the new bank in the cycle after the strobe, so that
no combinational path runs from ``slot_strobe`` to an output. ``sch_bank_release`` with ``sch_release_bank``
naming the retiring bank returns it to writable. A release that names any
other bank, or that comes while no bank is retiring, is ignored.

A strobe that the scheduler ignores as early (``sch_slot_ready`` low) swaps
nothing, so a committed shadow stays committed for the next accepted strobe.
The running slot keeps the bank it captured, and after a swap the old bank
stays retiring until the scheduler releases it after its last symbol.
Because ``sch_slot_ready`` comes from a register in the scheduler, the
accept needs no logic of the scheduler in the strobe cycle.

After the hard reset bank 0 is active and bank 1 is writable. Both hold the
reset values of the descriptor registers (zero, except the antenna gains at
``0x4000``). Until the first swap the active bank counts as the reset
descriptor, and the transition check passes.

Table RAMs
----------

Each bank has a PRB table (``esm_ram_sp``, 273 x 32) and four pilot pages
(``esm_ram_sp``, 3,276 x 32 each). The page selects the RAM, so the entry
index is the RAM address without an adder. The scheduler owns the PRB table
or the pilot RAMs of a bank in every cycle in which it reads them
(``sch_*_rd_en`` with ``sch_*_rd_bank`` naming the bank). In any other cycle
the PRB table serves a pending read by the other bank's PRB table write, else
a pending host write, else a pending host read, and the pilot RAMs serve a
pending host write, else a pending host read. The read data bus
of the scheduler is the RAM output of the bank (and page) that it named one
cycle earlier. A scheduler read of pilot entry 3,276 or above returns an
undefined value.

Each bank keeps a 273-bit written flag per PRB entry (cleared by the hard
reset only). Every read of the PRB table, by the scheduler, the host or the
other bank's write, registers the flag of the entry with the RAM read and
returns zero for an entry whose flag is clear, so no reader sees what the RAM
held before the hard reset. Each bank also keeps sixteen 9-bit use counters,
one per layer. A PRB table write reads the old entry first and updates every
counter by its new mask bit minus its old mask bit. The used layers of a bank are the layers whose counter is not zero. They include
every written entry, at or beyond ``n_PRB`` too, so you should write zero
masks to entries that you stop using.

PRB table comparison
~~~~~~~~~~~~~~~~~~~~

The PRB table check (code 19) compares up to 273 entries of the two banks,
which would take a pass through both RAMs at commit time. Instead
``esm_regs_compare`` keeps one flag per entry, set while the layer masks of
the two banks differ there. An entry never written since the hard reset
counts as zero, and the hard reset clears every flag. A PRB table write,
after reading its own old entry, reads the same entry of the other bank. The
other bank gives its mask, or zero when its written flag is clear, in the
cycle after the read, and the write sets or clears the entry's flag in the
cycle in which it writes the RAM. The comparison is symmetric, so a swap
changes no flag.

Only the shadow bank is written, and a commit cannot start before the last
write has completed, so the flags are current for the whole check. The
reduction takes ``n_PRB`` of the shadow bank, keeps the flags of entries
below it in groups of 16 (one register stage) and ORs the groups (a second
stage). The check registers the result with the symbol types and the
carrier comparison in its first stage, well inside ``CHECK_LAT``, so the
commit timing is unchanged and no check is left pending. A checker bound to
the register file keeps the masks of both banks as written and compares
every flag with them at every commit point.

Commit check
------------

The check runs as a fixed pipeline over the registers of the shadow bank
and of the active bank. Both are stable from the commit's apply cycle to its
commit point, because no other write runs and no swap can happen before the
shadow is committed. Every check of the interface document (section "Commit
status codes") is evaluated, and the response and the status come from all of
them. The arithmetic is on unsigned integers of the raw field values, with
``N = 1024 * 2^size`` (so the illegal size 3 gives 8,192), ``R(size)`` =
2,256, 4,304, 8,400, 8,400 for sizes 0 to 3, and ``c`` the cadence field as
written (0 to 7), so an illegal size or cadence can fail further checks too.
Multiplications by ``c``, 12 and 24 are shifts and adds, and the pipeline has
at most one adder or comparator per stage.

Transition check
~~~~~~~~~~~~~~~~

With the old values (``N_o``, ``c_o``, ``size_o``, ``n_o`` for ``n_PRB``)
taken from the active bank and the new values (``N``, ``c``, ``CP_0``) from
the shadow bank, the two conditions of the specification are computed
without subtraction:

* TRANS_DRAIN passes when ``c (4 CP_0 + 2 N) + c_o > 2 N_o + 128``,
* TRANS_READOUT passes when ``4 c (CP_0 + N) + c_o > R(size_o) + 24 n_o +
  128 + c``.

Both pass while the active bank is the reset descriptor. The table gives the
values for the long CP of symbol 0 (352, 176 and 88 samples at 4096, 2048
and 1024 points) and an old slot of 273, 170 or 85 PRBs.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Transition
     - Drain left
     - Drain right
     - Readout left
     - Readout right
   * - 4096 c1 to 1024 c1
     - 2,401
     - 8,320
     - 4,449
     - 15,081
   * - 4096 c1 to 4096 c1
     - 9,601
     - 8,320
     - 17,793
     - 15,081
   * - 4096 c1 to 2048 c2
     - 9,601
     - 8,320
     - 17,793
     - 15,082
   * - 4096 c1 to 1024 c4
     - 9,601
     - 8,320
     - 17,793
     - 15,084
   * - 2048 c2 to 1024 c4
     - 9,602
     - 4,224
     - 17,794
     - 8,516
   * - 1024 c4 to 4096 c1
     - 9,604
     - 2,176
     - 17,796
     - 4,425

The first row is rejected with both codes 15 and 16 and every other row
passes.

PRB table check
~~~~~~~~~~~~~~~

Code 19 fails when the symbol type table of the shadow bank has data
symbols but no pilot symbol and ``n_PRB`` or ``first_bin`` differs from the active bank's, or the
comparison above reports an entry below ``n_PRB``. The active bank's reset
values count as they are, so unlike the transition check this check runs
before the first swap too.

Result
~~~~~~

``COMMIT_FAILS`` takes one bit per failing code, and ``COMMIT_STATUS`` the
lowest failing code, or 0 when all pass. A commit with no failing check
returns OKAY and the bank becomes committed. Otherwise the commit returns
SLVERR and the bank stays writable. A commit while the shadow is committed or
retiring runs no check, returns SLVERR and sets code 1 (BANK_BUSY) with
``COMMIT_FAILS`` bit 1 alone.

Counters, status and interrupt
------------------------------

Every event input is registered once. An input pulse in cycle ``t`` adds one
to its counter at the end of ``t + 1`` and sets its status bit at the end of
``t + 1``, and ``irq`` follows the status and mask registers with one more
register, so it can change at the end of ``t + 2``. A counter stops at
``0xFFFFFFFF``. The counter clear command sets every counter to the event of
its own apply cycle, so a registered event in that cycle (an input pulse in
the cycle before) leaves the counter at 1. A status bit that is set and
cleared in one cycle stays set.

Calibration control
-------------------

``esm_regs_opt`` compares the fields that a ``CAL_CTRL`` write would leave
(the write data merged with the held value under the byte strobes) with the
held ``ENABLE`` and ``GROUPS`` in every cycle and registers the result. The
write data is held from the cycle before the apply cycle, and the fields
change only in an apply cycle, so the registered result is exact in the apply
cycle. ``reg_cal_ctrl_change`` pulses there only when a field changes. A
write that leaves both fields as they were takes effect in no register and
sends no pulse.

``CAL_EVENTS.SOLVED`` is held here. ``evt_cal_done`` sets it at the end of
its cycle, and a write of 1 clears it at the end of the apply cycle unless
``evt_cal_done`` is high in that cycle. ``CAL_CTRL.SOLVED`` reads the same
register. ``CAL_EVENTS.SKIPPED`` is held by the calibration unit, which
receives ``reg_cal_skipped_clear`` and answers with ``cal_skipped``, so the
register and ``CAL_STATUS.SKIPPED`` show one bit. In the base build
``CAL_EVENTS`` reads as zero and takes writes with OKAY and no effect.

The checker ``esm_regs_opt_chk`` asserts that the change pulse comes exactly
with the writes after which ``ENABLE`` or ``GROUPS`` differ, that the two
fields change only with a write, and the set and clear rules of ``SOLVED``
and of the ``SKIPPED`` clear pulse.

Datapath reset
--------------

The request (``DP_CTRL.REQUEST`` written 1) is taken in its apply cycle ``P``
unless a sequence is running, in which case it is ignored with OKAY. From
``P + 1`` ``reg_intake_stop`` and ``reg_flush_req`` are high and DONE is
clear. The register file registers the AND of ``det_quiet``, ``sinr_quiet``
and ``exp_quiet`` (in the base build ``det_quiet`` alone) while
``reg_flush_req`` is high. One cycle after this register is first high,
``reg_dp_clear`` rises and stays high for 16 cycles. At the end of the last
clear cycle the retiring bank is released, DONE and the DP_DONE status bit
are set, and ``reg_intake_stop`` and ``reg_flush_req`` fall. With all three
levels high from the start, ``reg_dp_clear`` is high from ``P + 3`` to
``P + 18`` and DONE reads 1 from ``P + 19``. Strobes swap nothing while
``reg_intake_stop`` is high.

The clear goes to every unit of the block, which is too large a load for
one driver at the clock. Each of the clear outputs therefore comes from a
register of its own, which loads the decode of the next sequence state, so
all of them equal the clear state in every cycle. The register copies are
marked to be kept, because synthesis would otherwise join them as equal
registers.

Verification
------------

The unit test in ``dv/unit/regs`` models the map, the bank rules and the
check formulas in the testbench from this document and the interface
document. It checks the reset value and access of every register, the bank
rules, every commit check with a failing case, the legal and the illegal
transitions, the counters, the status and ``irq``, the datapath reset with
``det_quiet`` held low, table RAM access against scheduler reads, and an
access in the first cycle after the hard reset ends. For code 19 it commits
slots without an occasion right after the hard reset, with an equal table
(accepted and made active, twice in a row), with a differing mask at entry 0
and at entry 272, with a differing ``n_PRB`` and ``first_bin``, at and
beyond ``n_PRB`` of an 85-PRB carrier, with an entry written back to zero
against one never written, and a slot with an occasion whose table differs
(accepted). It also reads the active PRB table while a shadow PRB write
reads the same RAM. The expected commit
results come from a Python implementation of the check formulas
(``gen_commit_cases.py``), which tracks the active descriptor and the PRB
tables of both banks across its cases. Every value in this unit is an exact integer, so every comparison is
exact. A Python script checks that ``esm_regmap.vh``, ``sw/esm_regs.h`` and
``esm_regs_pkg.sv`` agree.

A second testbench, ``tb_esm_regs_cal.sv``, writes ``CAL_CTRL`` with values
and byte strobes that change a field or leave both as they were, and clears
``CAL_EVENTS`` against a solution or a skip placed in each cycle from one
before the write's handshake to two after its apply cycle. It stands in for
the calibration unit's ``SKIPPED`` bit and compares the pulses, the outputs
and the reads with a model of the two registers written from the interface
document. It runs in both builds (``regs_cal_full`` and ``regs_cal_base``).
