Readback multiplexer and channel export (esm_rbmux, esm_export)
===============================================================

The readback multiplexer lets the calibration unit and the export unit read
slice data over one bus. It broadcasts a request to the sixteen slices and
then pops their readback FIFOs in slice order, one word per cycle, towards
the client that made the request.

The export unit copies the H RAM bank of every pilot occasion to memory
through the AXI4 master. For each PRB it asks the multiplexer for the eight H
words of every slice, multiplies every coefficient by the antenna's
calibration correction, writes the 128 corrected beats as the PRB's 4 KB
record and then one 32-byte exponent entry. Records stream at one beat per
cycle while the memory accepts them.

The export unit is built when ``OPT_EXPORT`` is set, and the multiplexer
when ``OPT_CAL`` or ``OPT_EXPORT`` is set. With calibration alone the
export's request input of the multiplexer must be tied low.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Module
     - Job
   * - ``esm_rbmux``
     - grant rules, request queue, broadcast, slice-order pops, response
       register
   * - ``esm_export``
     - the export unit's ports, quiet report
   * - ``esm_export_occ``
     - occasion completion, waiting occasion, drops, overtaking front
   * - ``esm_export_req``
     - export start, ring and sequence number, PRB requests, subbands,
       addresses, correction lock, abort pulses
   * - ``esm_export_cor``
     - correction reads, complex multiplies, rounding, exponent entry
   * - ``esm_export_axi``
     - W data buffer, entry FIFO, AW and W channels, write responses

Readback multiplexer ports
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 22 40

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``, ``rst_n``, ``reg_dp_clear``
     - in
     - 1
     - clock, asynchronous reset, datapath clear
   * - ``cal_rb_req``, ``cal_rb_req_buf``
     - in
     - 1
     - calibration request and its accumulation buffer
   * - ``cal_rb_req_words``
     - in
     - ``RB_WORDS_W``
     - words per slice, 1 to ``RB_FIFO_DEPTH``
   * - ``cal_rb_grant``
     - out
     - 1
     - one-cycle grant of the calibration request
   * - ``exp_rb_req``, ``exp_rb_req_bank``
     - in
     - 1
     - H request and its H bank
   * - ``exp_rb_req_prb``
     - in
     - ``PRB_W``
     - PRB of the H request
   * - ``exp_rb_grant``
     - out
     - 1
     - one-cycle grant of the H request
   * - ``rb_req_valid``, ``rb_req_kind``, ``rb_req_bank``
     - out
     - 1
     - broadcast to the slices, in the cycle of the grant
   * - ``rb_req_prb``, ``rb_req_words``
     - out
     - ``PRB_W``, ``RB_WORDS_W``
     - PRB (zero for calibration) and words per slice
   * - ``rb_valid_all``, ``rb_ok_all``
     - in
     - 16
     - FIFO head valid and ok flag of every slice
   * - ``rb_data_all``, ``rb_exp_all``
     - in
     - 16 x 256, 16 x 8
     - FIFO head data and exponent of every slice, show-ahead
   * - ``rb_pop_all``
     - out
     - 16
     - pop of one slice's valid head
   * - ``rb_rsp_valid``, ``rb_rsp_kind``, ``rb_rsp_ok``, ``rb_rsp_last``
     - out
     - 1
     - popped word, registered, last word of the request
   * - ``rb_rsp_slice``, ``rb_rsp_word``
     - out
     - ``SLICE_W``, ``RB_WORDS_W``
     - slice and word index of the popped word
   * - ``rb_rsp_data``, ``rb_rsp_exp``
     - out
     - 256, 8
     - data and exponent of the popped word

Export ports
------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 22 40

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``, ``rst_n``, ``reg_dp_clear``, ``reg_flush_req``
     - in
     - 1
     - clock, asynchronous reset, datapath clear, flush request
   * - ``reg_exp_enable``
     - in
     - 1
     - ``EXPORT_CTRL.ENABLE``
   * - ``reg_exp_base``, ``reg_exp_exp_base``
     - in
     - 32
     - ``EXPORT_BASE`` and ``EXPORT_EXP_BASE``, bits 11:0 ignored
   * - ``reg_exp_regions``
     - in
     - ``REG_EXPORT_REGIONS_W``
     - ``EXPORT_CTRL.REGIONS``
   * - ``reg_exp_size``
     - in
     - ``REG_EXPORT_SIZE_W``
     - ``EXPORT_SIZE``
   * - ``sch_re_valid``, ``sch_re_tag``, ``sch_re_ctl``
     - in
     - 1, ``TAG_W``, ``RECTL_W``
     - the scheduler's RE broadcast
   * - ``exp_rb_req``, ``exp_rb_req_bank``, ``exp_rb_req_prb``
     - out
     - 1, 1, ``PRB_W``
     - H request, held until ``exp_rb_grant``
   * - ``exp_rb_grant``
     - in
     - 1
     - grant from the multiplexer
   * - ``rb_rsp_*``
     - in
     -
     - the multiplexer's response, kind ``RB_KIND_H`` taken
   * - ``exp_cor_rd_en``, ``exp_cor_rd_buf``
     - out
     - 1
     - correction read of the locked buffer
   * - ``exp_cor_rd_sb``, ``exp_cor_rd_ant``
     - out
     - ``CAL_SB_W``, ``ANT_W``
     - subband and antenna of the read
   * - ``cal_cor_rd_data``
     - in
     - ``COR_W``
     - correction, ``COR_RD_LAT`` cycles after the read
   * - ``cal_cor_buf``, ``cal_cor_solved``
     - in
     - 1
     - current correction buffer, a solution exists
   * - ``cal_cor_sb_prbs``
     - in
     - ``DESC_SB_PRBS_W``
     - subband size in PRBs
   * - ``exp_cor_lock``, ``exp_cor_lock_buf``
     - out
     - 1
     - the export holds this buffer, from the cycle after the start until
       the last correction read of the export has returned
   * - ``export_hbank_busy``
     - out
     - 2
     - H banks with an occasion being exported or waiting, one bit per bank
       (to the bank checker only)
   * - ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``
     - 
     - 32 address, 256 data
     - AXI4 write master without IDs
   * - ``exp_pos_prb``, ``exp_pos_region``, ``exp_busy``
     - out
     - ``PRB_W``, 4, 1
     - ``EXPORT_POS``: next PRB, region, and busy from the cycle after the
       start until the last PRB is requested or skipped
   * - ``exp_quiet``
     - out
     - 1
     - flushed, nothing outstanding
   * - ``evt_export_abort``, ``evt_export_err``
     - out
     - 1
     - one pulse per counted event

Normal operation
----------------

You enable the export with ``EXPORT_CTRL.ENABLE`` and set the ring
(``EXPORT_BASE``, ``EXPORT_CTRL.REGIONS``, ``EXPORT_SIZE``,
``EXPORT_EXP_BASE``) before the first occasion. From then on every occasion
runs through these steps:

1. The last pilot symbol of the occasion is issued by the scheduler. Its last
   RE (``RECTL_SYM_LAST_BIT`` set, kind ``KIND_PILOT_LAST``) completes the
   occasion.
2. The occasion waits 214 cycles (``LAT_DMP + LAT_CHE_H + 64``), so that
   every slice has written the last PRB of the bank with a margin of about
   80 cycles, and for a running export to finish.
3. The export starts. It takes the next ring region, the correction buffer
   that is current and the configuration registers, and raises
   ``exp_busy``.
4. PRB ``p`` is requested from the readback bus, in ascending order from 0,
   whenever the W data buffer has room for its whole record. Its words are
   corrected and written to the buffer.
5. The AXI4 master writes the record in eight bursts and then the exponent
   entry in one single-beat burst.
6. The export ends when it has requested or skipped its last PRB. The words
   of its last requests, and the writes in the buffer, follow after the end.
   The next export can start at once, because every request carries its
   export's entry fields through the receive queue. It waits for the
   previous export's last correction read only when the current correction
   buffer is no longer the one the previous export locked.

Configuration
~~~~~~~~~~~~~

``ENABLE`` is sampled when an occasion completes. An occasion that completes
while ``ENABLE`` is clear is not exported and not counted, and a waiting
occasion is discarded without a count when ``ENABLE`` is clear at its start.
The other registers are sampled when an export starts and are held for the
whole export, so you can change them between occasions.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Value
     - Use
   * - ``R``
     - ``EXPORT_CTRL.REGIONS``, where 0 counts as 1
   * - ``S``
     - ``EXPORT_SIZE`` (0 to 511), PRB records per region
   * - ``n``
     - PRBs of the occasion, the PRB field of its completing RE plus 1
   * - ``P``
     - PRBs exported, ``min(n, S)``. With ``S`` = 0 the export starts and
       ends without a write.

Memory layout
-------------

Every address is a 32-bit byte address. Sums wrap at 2^32.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Item
     - Address
     - Size
   * - region ``r``
     - ``EXPORT_BASE + 4096 S r``
     - ``S`` records
   * - record of PRB ``p``
     - ``EXPORT_BASE + 4096 (S r + p)``
     - 4,096 bytes, 128 beats
   * - beat ``8k + w`` of a record
     - record ``+ 32 (8k + w)``
     - 32 bytes, H word ``w`` of slice ``k``
   * - exponent entry of PRB ``p``
     - ``EXPORT_EXP_BASE + 32 (S r + p)``
     - 32 bytes, one beat

Within beat ``8k + w``, bits ``32j+31:32j`` hold the corrected coefficient of
antenna ``m = 4k + w/2`` and layer ``8 (w % 2) + j`` (``j`` = 0 to 7), with I
in the low 16 bits and Q in the high 16 bits. The record therefore holds
antenna ``m``'s sixteen layers at byte offset ``64 m``.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Entry bits
     - Content
   * - ``8k+7:8k``
     - exponent of slice ``k`` (int8), after the headroom
   * - 137:128
     - slot number of the occasion
   * - 144
     - occasion within the slot (0 or 1)
   * - 152
     - H bank of the occasion
   * - 153
     - set when ``cal_cor_solved`` was high at the start of the export
   * - 191:160
     - occasion sequence number
   * - all others
     - zero

The slot number and H bank are the tag fields of the completing RE. The
occasion within the slot is 1 when the previously completed occasion carried
the same slot number and a lower symbol number, and 0 otherwise. Every
completed occasion updates this reference, exported or not.

Ring and sequence number
~~~~~~~~~~~~~~~~~~~~~~~~

The ring pointer and the sequence number start at 0 after the hard reset and
are not changed by the datapath reset. An export uses region ``r`` equal to
the ring pointer, or 0 when the pointer is ``R`` or more, and leaves the
pointer at ``r + 1``, or 0 when that equals ``R``. Its sequence number is the
number of exports started before it since the hard reset, modulo 2^32. An
occasion that is dropped or discarded takes neither a region nor a number.

Numerics
--------

Every coefficient ``h`` of antenna ``m`` in PRB ``p`` is multiplied by the
correction ``c`` of antenna ``m`` in subband ``b`` of the locked buffer.
``h`` is complex int16 as read back, and ``c`` is complex int20 with 14
fraction bits (I in bits 19:0 of the correction word, Q in bits 39:20)::

   re = h_re c_re - h_im c_im
   im = h_re c_im + h_im c_re
   out_re = sat16(floor((re + 2^18) / 2^19))
   out_im = sat16(floor((im + 2^18) / 2^19))

``sat16`` limits to -32,768 to 32,767. The products and sums are exact (37
bits). At ``c`` = 1.0 (``COR_UNITY``, I = ``0x4000``) the output is ``h / 32``
rounded half up, which the exponent makes up::

   exponent_k = min(e_k + 5, 127)

The headroom of 5 (``EXP_HEADROOM``) matches the range of the format, so a
correction of magnitude up to 32 does not saturate a coefficient whose
magnitude stays within ``2^15``. Only a coefficient and a correction that
are both near full scale, with their phases adding up, can still reach
``sat16``.

``e_k`` is the int8 exponent of slice ``k``'s word 0 of the PRB, and the
other seven words of the slice are assumed to carry the same exponent. The ok
flag of H words is not used.

The subband is ``b = min(floor(p / SB_PRBS), 7)`` with ``SB_PRBS`` the value
of ``cal_cor_sb_prbs`` at the start of the export, and ``b = 0`` when
``SB_PRBS`` is 0. Without a calibration unit every correction reads 1.0 and
``cal_cor_solved`` is low.

Overtaking and dropped occasions
--------------------------------

From its start, an export watches the RE broadcast for REs of kind
``KIND_PILOT_LAST`` whose tag carries the export's H bank. Such an RE belongs
to a later occasion that rewrites the bank, and the highest PRB field seen
among them is the overtaking front. The compare is made in the cycle of the
grant, which is also the cycle of the broadcast to the slices, and the front
then holds every RE issued in an earlier cycle, from the cycle before the
start on:

* A PRB at or below the front before its request is raised is skipped
  without a request.
* A PRB that reaches the front between the raise and the grant is still
  read, and its words are discarded.
* A granted PRB beyond the front is exported whole. The slices read it within
  about 30 cycles of the grant, and the estimator writes a PRB
  ``LAT_DMP + LAT_CHE_H`` (150) cycles after its first pilot RE is issued.

Each skipped or discarded PRB pulses ``evt_export_abort`` once, and neither
its record nor its entry is written.

An occasion that completes while another waits drops the waiting one, and
``evt_export_abort`` pulses ``min(n, S)`` times for it, with ``n`` of the
dropped occasion and ``S`` at the drop. Abort pulses come one per cycle from
a backlog counter, so a drop and skips can overlap.

Readback multiplexer
--------------------

The multiplexer keeps a queue of at most two granted requests. A request
that the rules allow is granted one cycle after the multiplexer sees it, and
the grant pulse and the broadcast (``rb_req_valid`` and its fields) come out
of registers in the same cycle. The request is ignored in the cycle of its
grant, so a client that drops its request after the grant is never granted
twice.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Request
     - Granted when
   * - calibration
     - the queue is empty
   * - H
     - no calibration request is waiting, no calibration request is queued,
       and at most one H request is queued

The calibration client therefore goes first, and an H request can be granted
while the previous one is still popped, so a slice never holds more than two
H PRBs (``RB_FIFO_DEPTH`` words). For a calibration request ``rb_req_bank``
carries the buffer and ``rb_req_prb`` is zero. An H request has
``RB_H_WORDS`` (8) words per slice.

The head request is popped from slice 0 to 15, its word count from each,
whenever the current slice's FIFO head is valid. The pop select is a
registered one-hot, so a slice's valid reaches its pop through one AND gate.
This is the only path from an input to an output of either module, and the
unit-level constraints, which give each side half a cycle, report it. Slices fill their FIFOs in
free H RAM cycles, so the response can have gaps. Each popped word appears
on ``rb_rsp_*`` one cycle later with the kind, slice and word index of the
request, and ``rb_rsp_last`` marks the last word of slice 15. A word count of
0 is illegal.

AXI4 master
-----------

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Field
     - Value
   * - ``awlen``
     - 15 for a record burst, 0 for an entry
   * - ``awsize``, ``awburst``
     - 5 (32 bytes), INCR
   * - ``awcache``, ``awprot``
     - ``0011`` (normal, non-cacheable, bufferable), ``000``
   * - ``wstrb``
     - all ones, or zero for beats fetched after ``reg_flush_req``
   * - ``bready``
     - high except in the hard reset and while ``reg_dp_clear`` is high

Record bursts are 512-byte aligned and entries 32-byte aligned, so no burst
crosses a 4 KB boundary. The address of a record burst is issued only when
its 16 beats are in the W data buffer and that of an entry when the entry is
complete, so WVALID never waits for data once a burst has started. W beats
follow the AW order. At most 32 bursts await their write
response, and every response other than OKAY pulses ``evt_export_err``.

Memories
--------

.. list-table::
   :header-rows: 1
   :widths: 22 26 52

   * - Memory
     - Size
     - Use
   * - W data buffer
     - 256 beats x 256 bits, ``esm_ram_1r1w``
     - corrected record beats, two records
   * - entry FIFO
     - 4 x 256 bits, flops
     - exponent entries
   * - W output FIFO
     - 4 x 258 bits, flops
     - beats with WLAST and the strobe flag
   * - address FIFO
     - 4 x 64 bits, flops
     - record and entry address of every granted PRB

A PRB's request is raised only when 128 buffer beats and one entry slot are
free, counting every granted record whose beats have not been read out.

Datapath reset
--------------

When ``reg_flush_req`` rises, the export raises no further readback request
and discards a waiting occasion without a count. A raised request is held
until its grant and its words are taken. From the cycle after the request
no new AW is issued (the AXI4 side registers the flush), a valid AW stays
until accepted, and every burst whose AW was issued is finished, the beats
fetched from then on with WSTRB zero. Because an AW is issued as soon
as its data is buffered, several bursts can be open at the flush, and all of
them are finished this way. ``exp_quiet`` rises when no
request is raised or queued, every started burst is finished, every write
response has come back and no abort pulse is owed. The remaining PRBs of the
running export are neither written nor counted.

``reg_dp_clear`` then clears every pointer, FIFO and state, except the ring
pointer, the sequence number and the occasion reference. AWVALID and WVALID
stay low while ``reg_dp_clear`` or the hard reset is asserted.

Schedule
--------

.. list-table::
   :header-rows: 1
   :widths: 46 54

   * - Step
     - Cycles
   * - completing RE to export start
     - 216, or the end of the running export
   * - start to first request
     - 3 (region, address, request)
   * - request to grant
     - 1 when the bus is free
   * - grant to first response word
     - 3 or more, as the slices answer
   * - response word to correction read
     - 1
   * - correction read to corrected beat in the buffer
     - ``COR_RD_LAT`` + 4 (6)
   * - last response word to the lock's release
     - 6, once the last correction read has returned

At full rate a PRB takes 128 response cycles and 129 beats on the W channel.
The export raises the next request as soon as the buffer has room, which is
about 20 cycles into the previous PRB's response, so the multiplexer can
grant it while the previous PRB is still popped.

Synthesis
---------

Both modules were synthesized alone at the slow corner against the unit
constraints of ``syn/esm.sdc``.

.. list-table::
   :header-rows: 1
   :widths: 14 30 12 10 12 22

   * - Unit
     - Make target
     - Slack (ps)
     - Cells
     - Area (um2)
     - Worst path
   * - esm_export
     - ``make synth UNIT=esm_export``
     - 29
     - 33,168
     - 7,253
     - correction register to product register (16 x 20 bits)
   * - esm_rbmux
     - ``make synth UNIT=esm_rbmux``
     - 35
     - 2,980
     - 434
     - ``rb_valid_all`` to the response registers (``rsp_exp_q``)

The export's area includes the eight 128 x 64 register-file macros of the W
data buffer. The multiplexer drives ``rb_pop_all`` from its registered pop
select, held until the selected slice's valid comes, so no path runs from an
input port to an output port. Under ideal clocks the
export reports -129 ps on the first multiplier stage (operand registers to
product registers), where the correction register drives all sixteen
multipliers without a buffer. The layout is to confirm this path.

Unit test
---------

The testbench ``dv/unit/export/tb_esm_export.sv`` runs ``esm_rbmux`` and
``esm_export`` with sixteen behavioural slices, a behavioural calibration
unit and an AXI4 memory. The slices keep an H RAM whose PRBs take the
contents of a new occasion ``LAT_DMP + LAT_CHE_H`` cycles after the PRB's
first last-pilot RE, and fill their FIFOs with random gaps. The memory has
random AWREADY and WREADY, random response delays and injected SLVERR
responses. Synthetic H words, exponents and corrections are hash functions
of the occasion, PRB, slice, word and antenna (``export_hash.py``), so the
reference needs no copy of the data.

``check_export.py`` builds the expected memory image from the specification
and compares every record beat and exponent entry, the EXPORT_ABORT and
EXPORT_ERR pulse counts, the export starts and regions, the request order
and the overtaking rule at each grant. Start and grant cycles come from the
log, because they depend on the memory's pace. The testbench itself checks
the calibration words and the order of every response, and the bound
checkers ``esm_export_chk`` and ``esm_rbmux_chk`` check the AXI4 rules, the
readback handshakes, the grant rules and the slice FIFO limit.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Case
   * - ``export_basic``
     - five exports over a ring of three regions, two-symbol occasions,
       occasions at two symbols of a slot, records beyond ``EXPORT_SIZE``,
       an occasion while ENABLE is clear, solves during an export (one
       waits for the lock), SLVERR responses
   * - ``export_dr15``
     - one-symbol occasions at symbols 12 and 13 and at symbol 0 of the next
       slot with memory backpressure: only the overtaken PRBs are aborted
   * - ``export_drop``
     - a waiting occasion dropped by a further completion
   * - ``export_flush``
     - datapath reset during an export: open bursts finished with WSTRB
       zero, responses taken, then quiet, and a later export
   * - ``export_calmix``
     - calibration requests of 4 to 16 words between the H requests of three
       exports, ring wrap with two regions
   * - ``export_rate``
     - a 64-PRB export into a memory that is always ready: at most 130
       cycles per PRB between grants from the third PRB on (129 beats each)
   * - ``export_ring``
     - REGIONS and EXPORT_SIZE changed between exports: a ring pointer
       beyond a smaller ring, REGIONS 0, EXPORT_SIZE 0, a subband size of 0
       and then 3
   * - ``export_hardreset``
     - hard reset during an export, the memory reset with it: no valid in
       the reset, the ring pointer, sequence number and corrections start
       again, and the exports after it are whole
   * - ``export_dr15_vl``
     - the DR-15 case with another seed in Verilator

Run one with ``python3 dv/run_tests --tests export_dr15``.
