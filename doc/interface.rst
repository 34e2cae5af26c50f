Estragon-MIMO interface
=======================

This document specifies what is seen at the ports and registers of
``esm_top``. Widths are the same in both builds. The behaviour between the
ports is in the specification, and the number formats in the numerics
document.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 26 8 8 58

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - 491.52 MHz clock
   * - ``rst_n``
     - in
     - 1
     - asynchronous active-low hard reset
   * - ``slot_strobe``
     - in
     - 1
     - one-cycle pulse, ``SLOT_START_DELAY`` (128) cycles before the slot's
       nominal first sample
   * - ``slot_number``
     - in
     - 10
     - slot number, sampled with ``slot_strobe``
   * - ``s_ant<p>_tdata``, p = 0 to 15
     - in
     - 32
     - sample of antenna ``4p + a``, antennas interleaved ``a`` = 0 to 3,
       I in bits 15:0, Q in bits 31:16
   * - ``s_ant<p>_tuser``
     - in
     - 5
     - bit 0 marks the first sample of a symbol (antenna 0, first CP
       sample), bits 4:1 carry the symbol number on that sample
   * - ``s_ant<p>_tvalid``
     - in
     - 1
     - one sample per cycle with TVALID high. There is no TREADY and the
       port never stalls.
   * - ``m_layer_tdata``
     - out
     - 512
     - layer ``l`` in bits ``32l+31:32l``, I in the low half
   * - ``m_layer_tkeep``
     - out
     - 64
     - four bytes per layer, set for the layers of the PRB's mask
   * - ``m_layer_tuser``
     - out
     - 40
     - see the layer TUSER table
   * - ``m_layer_tlast``
     - out
     - 1
     - last beat of a PRB packet (subcarrier 11), or a null beat
   * - ``m_layer_tvalid``, ``m_layer_tready``
     - out, in
     - 1
     - AXI4-Stream handshake
   * - ``m_sinr_tdata``
     - out
     - 256
     - layer ``l`` SINR in bits ``16l+15:16l`` (full build)
   * - ``m_sinr_tkeep``
     - out
     - 32
     - two bytes per active layer
   * - ``m_sinr_tuser``
     - out
     - 37
     - see the SINR TUSER table
   * - ``m_sinr_tlast``, ``m_sinr_tvalid``, ``m_sinr_tready``
     - out, out, in
     - 1
     - TLAST on the last beat of an occasion, or a null beat that closes
       it. Idle in the base build.
   * - ``s_axil_aw*``, ``w*``, ``b*``, ``ar*``, ``r*``
     - 
     - 20 address, 32 data
     - AXI4-Lite slave: ``awaddr``, ``awprot``, ``awvalid``, ``awready``,
       ``wdata``, ``wstrb``, ``wvalid``, ``wready``, ``bresp``, ``bvalid``,
       ``bready``, ``araddr``, ``arprot``, ``arvalid``, ``arready``,
       ``rdata``, ``rresp``, ``rvalid``, ``rready``
   * - ``m_axi_aw*``, ``w*``, ``b*``
     - 
     - 32 address, 256 data
     - write-only AXI4 master without IDs: ``awaddr``, ``awlen``,
       ``awsize``, ``awburst``, ``awcache``, ``awprot``, ``awvalid``,
       ``awready``, ``wdata``, ``wstrb``, ``wlast``, ``wvalid``,
       ``wready``, ``bresp``, ``bvalid``, ``bready``. Idle in the base
       build. The memory behind it must be reset with ``rst_n``.
   * - ``irq``
     - out
     - 1
     - level, OR of the masked sticky status bits

Layer TUSER
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 14 66

   * - Field
     - Bits
     - Description
   * - slot
     - 9:0
     - slot number of the symbol
   * - symbol
     - 13:10
     - symbol number
   * - prb
     - 22:14
     - PRB index
   * - subcarrier
     - 26:23
     - subcarrier within the PRB, 0 to 11
   * - exponent
     - 34:27
     - int8 output exponent of the PRB
   * - floored
     - 35
     - a pivot of this PRB's factor was clamped to the floor
   * - incomplete
     - 36
     - a slice missed this data symbol or disagreed with the timeline
   * - flush
     - 37
     - null beat closing a packet at a datapath reset
   * - dropped
     - 38
     - null beat closing a packet cut by a live queue overflow
   * - backlog
     - 39
     - the beat was detected from the RE buffer

SINR TUSER
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 14 66

   * - Field
     - Bits
     - Description
   * - slot
     - 9:0
     - slot number of the occasion
   * - prb
     - 18:10
     - PRB index
   * - occasion
     - 19
     - occasion within the slot
   * - flush
     - 20
     - null beat closing a packet at a datapath reset
   * - floored
     - 36:21
     - per-layer pivot floor flags

Registers
---------

The AXI4-Lite slave decodes a 20-bit byte address. Every register is a
32-bit word at an address that is a multiple of 4, and address bits 1:0 and
``awprot`` and ``arprot`` are ignored. The names below are the localparams of
``esm_regmap.vh``, the ``ESM_`` defines of ``sw/esm_regs.h`` and the
constants of the testbench package ``esm_regs_pkg``.

A write gets one of three responses. OKAY means that it took effect. SLVERR
means that it was refused and changed nothing: a write to a read-only
register, to the active window, to a bank that is committed, active or
retiring, a table write with ``wstrb`` other than ``1111``, a failing commit
and a refused command. DECERR means that nothing is mapped at the address. A
read gets OKAY with the value, or DECERR with zero data at an unmapped
address. Write-only registers read as zero. The register file takes one write
and one read at a time, and reads never wait for writes.

Within a register, ``wstrb`` selects the bytes that are written, and the
other bytes keep their value. For a command or write-one-to-clear register the
bytes not strobed count as zero. Reserved bits read as zero and ignore writes.

Address map
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 24 54

   * - Address
     - Name
     - Contents
   * - ``0x00000``
     - ``REG_CTRL_BASE``
     - control and status registers, event counters
   * - ``0x01000``
     - ``REG_DESC_SHADOW_BASE``
     - descriptor registers of the shadow bank
   * - ``0x02000``
     - ``REG_DESC_ACTIVE_BASE``
     - descriptor registers of the active bank, read-only
   * - ``0x04000``
     - ``REG_PRB_SHADOW_BASE``
     - PRB table of the shadow bank, entry ``p`` (0 to 272) at ``+ 4p``
   * - ``0x05000``
     - ``REG_PRB_ACTIVE_BASE``
     - PRB table of the active bank, read-only
   * - ``0x08000``
     - ``REG_CAL_BASE``
     - calibration window, read-only (full build)
   * - ``0x40000``
     - ``REG_PILOT_SHADOW_BASE``
     - pilot pages of the shadow bank, page ``g`` (0 to 3) entry ``k`` (0 to
       3,275) at ``+ 0x4000 g + 4k``
   * - ``0x50000``
     - ``REG_PILOT_ACTIVE_BASE``
     - pilot pages of the active bank, read-only

Every other address is unmapped, and so are PRB entries from 273 and pilot
entries from 3,276. The shadow windows always address the bank that is not
active, whatever its state, so you can read a committed or retiring bank
through them. A PRB table entry holds the layer mask in bits 15:0 and the
allocation boundary bits in bits 31:16. A pilot entry holds I in bits 15:0
and Q in bits 31:16. The table RAMs are not cleared by any reset, but a PRB
table entry that was never written since the hard reset reads as zero, both
through the windows and in the datapath. A pilot entry that was never written
holds an undefined value.

Control registers
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 18 40 14 18

   * - Address
     - Name
     - Fields
     - Reset
     - Access
   * - ``0x000``
     - ``ID``
     - 0 OPT_SINR, 1 OPT_CAL, 2 OPT_EXPORT (options of the build), 15:8
       version ``0x10`` (release 1.0, major in 15:12 and minor in 11:8),
       31:16 block ID ``0xE5A7``
     - options
     - read-only
   * - ``0x004``
     - ``BANK_STATUS``
     - 0 ACTIVE (active bank), 2:1 SHADOW_STATE (0 writable, 1 committed, 2
       retiring), 31:16 SWAP_COUNT (swaps since the hard reset, wrapping)
     - 0
     - read-only
   * - ``0x008``
     - ``BANK_CMD``
     - 0 COMMIT, 1 UNCOMMIT
     - 0
     - write-only
   * - ``0x00C``
     - ``COMMIT_STATUS``
     - 7:0 CODE of the last commit command
     - 0
     - read-only
   * - ``0x010``
     - ``COMMIT_FAILS``
     - 19:0, bit ``i`` set when check ``i`` failed in the last commit command
     - 0
     - read-only
   * - ``0x014``
     - ``STATUS``
     - 15:0 sticky event bits (table below)
     - 0
     - write 1 to clear
   * - ``0x018``
     - ``IRQ_MASK``
     - 15:0, bit set: the status bit drives ``irq``
     - 0
     - read-write
   * - ``0x01C``
     - ``DP_CTRL``
     - 0 REQUEST (write 1 to start a datapath reset, reads 1 while it runs),
       8 DONE (set when a sequence completes, cleared by the next request)
     - 0
     - write-only bit 0, read-only
   * - ``0x020``
     - ``CNT_CLEAR``
     - 0 ALL (write 1 to clear every event counter)
     - 0
     - write-only
   * - ``0x030``
     - ``CAL_CTRL``
     - 0 ENABLE, 8 SOLVED (read-only copy of ``CAL_EVENTS.SOLVED``), 20:16
       GROUPS (transmitting groups of a calibration run, 1 to 16, 0 counts
       as 16). A write that changes ENABLE or GROUPS clears the calibration
       symbol position and abandons a run that has begun. A write that
       leaves both as they were has no effect.
     - 0
     - read-write
   * - ``0x034``
     - ``EXPORT_CTRL``
     - 0 ENABLE, 11:8 REGIONS (number of occasion regions in the ring)
     - 0
     - read-write
   * - ``0x038``
     - ``EXPORT_BASE``
     - 31:12 base address of the export ring (4 KB aligned)
     - 0
     - read-write
   * - ``0x03C``
     - ``EXPORT_SIZE``
     - 8:0 PRB records per region
     - 0
     - read-write
   * - ``0x040``
     - ``EXPORT_EXP_BASE``
     - 31:12 base address of the exponent tables (4 KB aligned)
     - 0
     - read-write
   * - ``0x044``
     - ``EXPORT_POS``
     - 8:0 PRB of the running export, 19:16 its region, 24 BUSY
     - 0
     - read-only
   * - ``0x048``
     - ``CAL_EVENTS``
     - 0 SOLVED (a calibration solution was written), 1 SKIPPED (a
       calibration symbol was skipped)
     - 0
     - write 1 to clear

In the base build ``CAL_CTRL``, ``EXPORT_CTRL`` to ``EXPORT_POS``,
``CAL_EVENTS`` and the calibration window read as zero and take writes with
OKAY and no effect. The event counters of the left-out units are not among
them. They read as zero and, like every counter, answer writes with SLVERR.

Calibration window
~~~~~~~~~~~~~~~~~~

The calibration unit answers reads of the window at ``REG_CAL_BASE`` within
32 cycles. Writes get SLVERR. Words that are not listed read as zero.

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - Address
     - Name
     - Fields
   * - ``0x08000 + 8 (64 b + a)``
     - ``CAL_COR_BASE``
     - I of the correction of antenna ``a`` in subband ``b`` of the current
       solution, int20 with 14 fraction bits, sign-extended to 32 bits
       (``0x4000`` before the first solve)
   * - ``0x08004 + 8 (64 b + a)``
     - ``CAL_COR_BASE + 4``
     - Q of the same correction, sign-extended (0 before the first solve)
   * - ``0x09000 + 4g``
     - ``CAL_VALID_BASE``
     - bit ``k``: the pair of transmitting group ``g`` and receiving slice
       ``k`` was valid in the last solve that ended
   * - ``0x09040``, ``0x09044``
     - ``CAL_FLAGGED0``, ``CAL_FLAGGED1``
     - antennas 0 to 31 and 32 to 63, bit set: the antenna was masked or had
       no valid pair in the last solve that ended and kept its previous
       correction (all ones after a failed solve)
   * - ``0x09048``
     - ``CAL_STATUS``
     - 15:0 EXCLUDED (antenna pairs left out of the last solve that ended
       for an invalid direction), 22:16 RUN_SYMBOL (the calibration symbol
       position ``p``, 0 to ``4 G - 1``), 24 BUSY (a completed run waits
       for its last readback or its solve, or its solve runs, as the
       specification's "Calibration" section gives), 25 BUFFER (current
       correction buffer), 26 SOLVED_ANY (a solve has completed since the
       hard reset), 27 SKIPPED (read-only copy of ``CAL_EVENTS.SKIPPED``),
       28 NO_ANCHOR (the last solve that ended failed because the reference
       had no valid pair), 29 SILENT_REF (the last solve that ended failed because the
       reference was silent in a subband)
   * - ``0x0904C``, ``0x09050``
     - ``CAL_SATURATED0``, ``CAL_SATURATED1``
     - antennas 0 to 31 and 32 to 63, bit set: a correction of the antenna
       saturated in some subband of the last solve that ended (zero after a
       failed solve)
   * - ``0x09054``, ``0x09058``
     - ``CAL_STALE0``, ``CAL_STALE1``
     - antennas 0 to 31 and 32 to 63, bit set: the antenna's corrections in
       the current buffer were solved against another reference than the
       solve that made the buffer current

The window has ``REG_CAL_WINDOW_WORDS`` (2,048) words, from ``0x08000`` to
``0x09FFC``. The valid bits, ``CAL_FLAGGED0``, ``CAL_FLAGGED1``,
``CAL_SATURATED0``, ``CAL_SATURATED1`` and EXCLUDED change together when a
solve ends, ``CAL_STALE0`` and ``CAL_STALE1`` change with ``CAL_DONE``, and a
solve that a datapath reset abandons leaves all of them as they were. The
calibration section of the specification gives the skip rule, the failed
solve and the reference of a kept correction.

Event counters and status
~~~~~~~~~~~~~~~~~~~~~~~~~

Each counter is 32 bits, counts one per event pulse, stops at ``0xFFFFFFFF``
and is read-only. ``CNT_CLEAR`` sets all of them to zero. The counters of
units that the build leaves out read as zero.

.. list-table::
   :header-rows: 1
   :widths: 20 30 14 36

   * - Address
     - Counter
     - Status bit
     - Event
   * - ``0x100``
     - ``CNT_STROBE_ERR``
     - 3
     - early slot strobe
   * - ``0x104``
     - ``CNT_TAG_ERR``
     - 4
     - slice tag or part disagrees with the timeline
   * - ``0x108``
     - ``CNT_INCOMPLETE``
     - 5
     - data symbol with a slice missing
   * - ``0x10C``
     - ``CNT_FLOOR``
     - 6
     - pivot clamped to the floor
   * - ``0x110``
     - ``CNT_LIVE_DROP``
     - 7
     - live symbol dropped at a full live queue
   * - ``0x114``
     - ``CNT_NO_FACTOR``
     - 8
     - data symbol without a valid factor
   * - ``0x118``
     - ``CNT_BACKLOG_DISCARD``
     - 9
     - backlog discarded
   * - ``0x11C``
     - ``CNT_OUT_SAT``
     - 10
     - detected value saturated
   * - ``0x120``
     - ``CNT_SINR_DROP``
     - 11
     - SINR occasion cut by a hold-off past the factor bank's reuse (full
       build)
   * - ``0x124``
     - ``CNT_EXPORT_ABORT``
     - 12
     - export overtaken by the estimator (full build)
   * - ``0x128``
     - ``CNT_EXPORT_ERR``
     - 13
     - export write error (full build)
   * - ``0x12C``
     - ``CNT_CAL_DONE``
     - 14
     - calibration solution written (full build)
   * - ``0x130``
     - ``CNT_CAL_SKIP``
     - none
     - calibration symbol skipped: it began with ``CAL_CTRL.ENABLE`` set and
       no run armed (full build)
   * - ``0x134``
     - ``CNT_CAL_SAT``
     - none
     - saturated correction of a completed solve, once per antenna and
       subband, counted one per cycle from ``CAL_DONE`` (full build)
   * - ``0x200 + 4s``
     - ``CNT_MISALIGN_BASE``, slice ``s``
     - 0
     - misaligned symbol in slice ``s``
   * - ``0x240 + 4s``
     - ``CNT_RESET_DISCARD_BASE``, slice ``s``
     - 2
     - sample discarded during a datapath reset
   * - ``0x300 + 4a``
     - ``CNT_SAT_BASE``, antenna ``a``
     - 1
     - input sample saturated at the gain. Only the body samples of a
       matched symbol whose type is not empty count. CP samples and samples
       outside a matched symbol do not.

``STATUS`` bit 15 (DP_DONE) is set when a datapath reset completes. A status
bit is set by any event of its class and stays set until software writes 1 to
it. ``irq`` is high while any status bit with its mask bit set is high.

Descriptor registers
~~~~~~~~~~~~~~~~~~~~

The offsets below are added to either descriptor window. Writes reach the
shadow bank only, and only while it is writable.

.. list-table::
   :header-rows: 1
   :widths: 14 18 50 18

   * - Offset
     - Name
     - Fields
     - Reset
   * - ``0x000``
     - ``D_FORMAT``
     - 1:0 FFT_SIZE (0 1024, 1 2048, 2 4096), 6:4 CADENCE, 8 COMB4,
       9 TCODE_EN, 10 NOISE_OVR_EN
     - 0
   * - ``0x004``
     - ``D_CARRIER``
     - 8:0 NPRB (1 to 273), 27:16 FIRST_BIN. An NPRB above 273 is
       forbidden and is not checked by the commit.
     - 0
   * - ``0x008``
     - ``D_NOISE_SCALE``
     - 15:0 noise scale, uint16 with 14 fraction bits (``0x4000`` is 1.0),
       multiplies the estimated noise before it is added to the Gram diagonal
     - 0
   * - ``0x00C``
     - ``D_NOISE_OVR``
     - 15:0 override mantissa (uint16), 23:16 override exponent (int8). The
       override is ``mantissa * 2^exponent`` in store units squared.
     - 0
   * - ``0x010``
     - ``D_FLOOR``
     - 23:0 pivot floor, uint24. A pivot below ``FLOOR * 2^-24`` times the
       largest regularized diagonal element of the PRB is clamped.
     - 0
   * - ``0x014``
     - ``D_CAL``
     - 5:0 reference antenna, 11:8 sweeps (0 selects the default of 8,
       1 to 15 give that number), 19:16 subbands ``S``, 28:20 PRBs per
       subband ``SB_PRBS``
     - 0
   * - ``0x018``
     - ``D_SYMT``
     - type of symbol ``s`` in bits ``2s+1:2s`` (0 empty, 1 data, 2 pilot,
       3 calibration)
     - 0
   * - ``0x01C``
     - ``D_PAGE``
     - pilot page of symbol ``s`` in bits ``2s+1:2s``
     - 0
   * - ``0x020``
     - ``D_COMB_OFF``
     - comb offset of layer ``l`` in bits ``2l+1:2l``
     - 0
   * - ``0x024``
     - ``D_CODES``
     - frequency code of layer ``l`` in bit ``l``, time code in bit ``16+l``
     - 0
   * - ``0x028``, ``0x02C``
     - ``D_ANT_MASK0``, ``D_ANT_MASK1``
     - antennas 0 to 31 and 32 to 63, bit set: the antenna is masked
     - 0
   * - ``0x030``
     - ``D_LAYERS_USED``
     - 15:0 layers that some written PRB table entry of the bank uses
       (read-only)
     - 0
   * - ``0x040 + 4s``
     - ``D_CP_BASE``, symbol ``s`` (0 to 13)
     - 9:0 CP length in samples per antenna
     - 0
   * - ``0x100 + 4a``
     - ``D_GAIN_BASE``, antenna ``a``
     - 15:0 gain, 14 fraction bits
     - ``0x4000``
   * - ``0x200 + 4i``
     - ``D_SMOOTH_BASE``, ``i = 7e + t``
     - 15:0 coefficient of set ``e`` (0 to 15), tap ``t`` (0 to 6)
     - 0

Every other offset in a window is unmapped. ``D_LAYERS_USED`` counts every
PRB table entry written since the hard reset, at or beyond NPRB too, so write
a zero mask to an entry that you stop using.

Bank states
~~~~~~~~~~~

One bank is active and the other, the shadow, is writable, committed or
retiring. After the hard reset bank 0 is active with the reset values, and
bank 1 is writable.

.. list-table::
   :header-rows: 1
   :widths: 26 26 48

   * - Event
     - Shadow state
     - Outcome
   * - commit (``BANK_CMD`` = 1)
     - writable
     - the checks run; all pass: OKAY and committed; any fails: SLVERR and
       writable
   * - commit
     - committed or retiring
     - SLVERR, code 1 (BANK_BUSY), nothing changes
   * - uncommit (``BANK_CMD`` = 2)
     - committed
     - OKAY, writable
   * - uncommit
     - writable or retiring
     - SLVERR, nothing changes
   * - ``BANK_CMD`` = 3
     - any
     - SLVERR, nothing changes
   * - ``BANK_CMD`` = 0
     - any
     - OKAY, nothing changes
   * - ``slot_strobe``
     - committed
     - the shadow becomes active (``reg_swap``), the old active bank becomes
       the retiring shadow, ``SWAP_COUNT`` counts
   * - ``slot_strobe``
     - writable or retiring
     - nothing; the active descriptor carries into the next slot
   * - bank release by the scheduler, when no unit holds the bank any more
     - retiring
     - writable; a release that names the active bank is ignored
   * - end of a datapath reset
     - retiring
     - writable

A retiring bank stays retiring while any unit still reads it: the
scheduler's readout and backlog, the ingest, demapper, calibration
accumulator and estimator of every slice, the LDL^H engine and the
calibration unit. Without backlog it becomes writable 27 cycles after the
last RE of a data symbol (measured by ``sched_release`` and
``top_random_s1``). After a pilot symbol it stays retiring until the LDL^H
engine has taken the last Gram word of the occasion. Backlog of the bank
keeps it retiring
until the backlog is drained or discarded, so when you commit a descriptor
for every slot, poll ``BANK_STATUS.SHADOW_STATE`` for writable before you
write the shadow.

The commit check takes a fixed time and the commit response waits for it
(see the register file document). The check compares the shadow with the
active bank, which is the descriptor it will follow. No check is left pending
after the response: the PRB table comparison of code 19 is kept up to date by
every PRB table write, which reads the same entry of the active bank before it
writes, so a write to the PRB table takes a few cycles longer than a write to
the pilot RAM.

Commit status codes
~~~~~~~~~~~~~~~~~~~

``COMMIT_STATUS`` holds the lowest failing code, or 0 (OK) when the commit
passed, and ``COMMIT_FAILS`` one bit per failing code. Every condition uses
the field values of the shadow bank as written, with ``N = 1024 * 2^FFT_SIZE``,
``c`` the cadence, ``R_N`` the readout offset of ``esm_timing.vh`` (the 4096
value for FFT_SIZE 3) and ``CP_min`` the smallest CP entry. Layers are those
of ``D_LAYERS_USED``.

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - Code
     - Name
     - Fails when
   * - 1
     - BANK_BUSY
     - the shadow is committed or retiring (no check runs)
   * - 2
     - FFT_SIZE
     - FFT_SIZE is 3
   * - 3
     - CADENCE
     - the cadence is not 1, 2 or 4
   * - 4
     - NPRB_ZERO
     - NPRB is 0
   * - 5
     - NPRB_SIZE
     - ``12 NPRB > N``
   * - 6
     - FIRST_BIN
     - ``FIRST_BIN + 12 NPRB > N``
   * - 7
     - READOUT
     - ``R_N + 24 NPRB + 64 > 4 c (CP_min + N)``
   * - 8
     - PRE_PILOT
     - more than three data symbols before the first pilot symbol (all data
       symbols when there is no pilot symbol)
   * - 9
     - OCC_COUNT
     - more than two occasions
   * - 10
     - OCC_LENGTH
     - three or more adjacent pilot symbols
   * - 11
     - LAYER_OFFSET
     - a used layer has comb offset 2 or 3 while COMB4 is clear
   * - 12
     - LAYER_DUP
     - two used layers have the same (offset, frequency code, time code),
       the time code counting only with TCODE_EN set
   * - 13
     - TCODE
     - TCODE_EN is set and an occasion has one symbol
   * - 14
     - CAL_REF
     - full build: the reference antenna of ``D_CAL`` is masked
   * - 15
     - TRANS_DRAIN
     - the transition check's first condition fails
   * - 16
     - TRANS_READOUT
     - the transition check's second condition fails
   * - 17
     - CAL_SUBBAND
     - full build, the descriptor has a calibration symbol, and ``S`` is not
       1 to 8, ``SB_PRBS`` is 0, ``NPRB > S SB_PRBS`` or ``NPRB <= (S - 1)
       SB_PRBS``
   * - 18
     - CP_LEAD
     - ``c CP_min < 64 + c``, so a port leading by 64 cycles would start its
       body inside the previous symbol's CP window
   * - 19
     - PRB_TABLE
     - the symbol type table has data symbols but no pilot symbol, and ``NPRB`` or
       ``FIRST_BIN`` differs from the active bank's, or the layer mask (bits
       15:0) of a PRB table entry below ``NPRB`` differs from the same entry
       of the active bank

An occasion is a run of adjacent pilot symbols, so two adjacent pilot symbols
form one two-symbol occasion and a data symbol can never sit inside an
occasion. The transition conditions are those of the specification's
"Transition check", with the old FFT size, cadence and NPRB taken from the
active bank. They pass while the active bank still holds the reset values
(before the first swap).

Code 19 is the specification's "PRB table check". A PRB table entry that was
never written since the hard reset reads and compares as zero, and the reset
values of the active bank count as they are, so before the first swap a
descriptor with data symbols but without a pilot symbol passes only with ``NPRB``, ``FIRST_BIN`` and
its layer masks below ``NPRB`` all zero, and then fails code 4 (NPRB_ZERO).

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests in one cycle
     - Outcome
   * - a strobe and the completion of a commit check that passes
     - the commit takes effect and the bank swaps at that strobe (the swap
       wins), the commit gets OKAY
   * - a strobe and the apply cycle of a write to the shadow window, or of
       an uncommit
     - the swap wins, the write or uncommit gets SLVERR and changes nothing
   * - a commit and a write
     - cannot meet, because the write channel takes one write at a time and
       the commit response waits for its check
   * - a strobe, a write or an uncommit while a commit is checked
     - a strobe before the commit point swaps nothing and the check goes on
       (the shadow is not committed yet); a write or an uncommit waits for
       the commit response. No part of a check, the PRB table check
       included, is left pending after the response
   * - a strobe during a datapath reset (``reg_intake_stop`` high)
     - no swap; a committed shadow stays committed and swaps at the first
       strobe after the reset
   * - an early strobe (counted in ``STROBE_ERR``)
     - no swap. The banks swap only at a strobe that the scheduler accepts,
       so ``BANK_STATUS`` always shows the descriptor bank of the running
       slot
   * - a host read of a table RAM and a scheduler read of the same bank
     - the scheduler reads, and the host read waits for a cycle without a
       scheduler read of that bank (at most one cycle at the scheduler's
       rate)
   * - a host read of the active bank's PRB table and the read of the same
       table by a PRB table write to the shadow bank
     - the write's read goes first, and the host read waits for a free cycle
       (the write reads the active bank once)
   * - a host write and a scheduler read of a table RAM
     - host writes reach only a writable shadow, which the scheduler does not
       read; if it does, the scheduler still goes first
   * - a write to a committed, active or retiring bank
     - SLVERR, nothing changes
   * - a datapath reset request while one runs
     - OKAY, ignored
   * - an event and ``CNT_CLEAR`` in its apply cycle
     - the counter restarts at 1 (the event is counted after the clear)
   * - a status bit set and cleared in one cycle
     - the bit stays set
   * - a calibration solution and a write of 1 to ``CAL_EVENTS.SOLVED``
     - SOLVED is set
   * - a skipped calibration symbol and a write of 1 to
       ``CAL_EVENTS.SKIPPED``
     - the skip is counted and SKIPPED is set
   * - a skipped calibration symbol and a write of ``CAL_CTRL`` that changes
       ENABLE or GROUPS
     - as the skip rule of the specification's calibration section gives:
       the skip is counted, SKIPPED is set and the position stays 0
   * - a calibration symbol in flight and a write of ``CAL_CTRL`` that
       changes neither ENABLE nor GROUPS
     - the write has no effect, and the symbol is accumulated or skipped as
       without it
   * - a solve that ends and a write of ``CAL_CTRL``
     - the solve ends as without the write (a complete run is stopped only
       by a datapath reset)
   * - a host read of the calibration window and a correction read of the
       export
     - the export reads, and the host read waits (the answer still comes
       within 32 cycles)
   * - any request while ``rst_n`` is low
     - not accepted, because every READY and VALID is low. A transfer in
       flight at the reset is dropped. The specification's "Clock, reset and
       builds" section gives the clock edge at which each port can accept a
       transfer after ``rst_n`` rises.

Datapath reset
~~~~~~~~~~~~~~

Writing 1 to ``DP_CTRL.REQUEST`` starts the sequence of the specification's
"Resets" section. ``reg_intake_stop`` and ``reg_flush_req`` go high, the
register file waits until ``det_quiet``, ``sinr_quiet`` and ``exp_quiet`` are
high in the same cycle (the last two only in the full build), raises
``reg_dp_clear`` for 16 cycles, releases a retiring bank, and sets
``DP_CTRL.DONE`` and ``STATUS.DP_DONE``. Configuration, tables, counters and a
committed shadow keep their state. The AXI4-Lite port stays up throughout.
