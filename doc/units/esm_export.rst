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

Both modules are built when ``OPT_EXPORT`` is set. The multiplexer is also
built when only ``OPT_CAL`` is set, and the export unit's request port is then
tied off.

Normal operation
----------------

You enable the export with ``EXPORT_CTRL.ENABLE`` and set the ring
(``EXPORT_BASE``, ``EXPORT_CTRL.REGIONS``, ``EXPORT_SIZE``,
``EXPORT_EXP_BASE``) before the first occasion. From then on every occasion
runs through these steps:

1. The last pilot symbol of the occasion is issued by the scheduler. Its last
   RE (``RECTL_SYM_LAST_BIT`` set, kind ``KIND_PILOT_LAST``) completes the
   occasion.
2. The occasion waits ``EXP_START_DELAY`` (214) cycles, so that every slice
   has written the last PRB of the bank, and for a running export to finish.
3. The export starts. It takes the next ring region, the correction buffer
   that is current and the configuration registers, and raises
   ``exp_busy``.
4. PRB ``p`` is requested from the readback bus, in ascending order from 0,
   whenever the W data buffer has room for its whole record. Its words are
   corrected and written to the buffer.
5. The AXI4 master writes the record in eight bursts and then the exponent
   entry in one single-beat burst.
6. The export ends when the last word of its last PRB has been received.
   Writes still in the buffer drain after the end, and the next export can
   start at once.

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
correction ``c`` of antenna ``m`` in subband ``b`` of the locked buffer. Both
are complex int16, ``h`` as read back and ``c`` with 13 fraction bits::

   re = h_re c_re - h_im c_im
   im = h_re c_im + h_im c_re
   out_re = sat16(floor((re + 2^14) / 2^15))
   out_im = sat16(floor((im + 2^14) / 2^15))

``sat16`` limits to -32,768 to 32,767. The products and sums are exact (33
bits). At ``c`` = 1.0 (``COR_UNITY``, ``0x2000``) the output is ``h / 4``
rounded half up, which the exponent makes up::

   exponent_k = min(e_k + 2, 127)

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
among them is the overtaking front. The compare is made when the readback bus
grants a PRB's request, which is when the slices will read it:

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

The multiplexer keeps a queue of at most two granted requests. A request is
granted in the cycle in which its request input is high and the rules allow
it, and the grant is a combinational pulse. The broadcast
(``rb_req_valid`` and its fields) follows one cycle after the grant.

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
whenever the current slice's FIFO head is valid. Slices fill their FIFOs in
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
follow the AW order. At most ``EXP_MAX_BURSTS`` (32) bursts await their write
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
until its grant and its words are taken. No new AW is issued, a valid AW
stays until accepted, and every burst whose AW was issued is finished, the
beats fetched from then on with WSTRB zero. ``exp_quiet`` rises when no
request is raised or queued, every started burst is finished, every write
response has come back and no abort pulse is owed. The remaining PRBs of the
running export are neither written nor counted.

``reg_dp_clear`` then clears every pointer, FIFO and state, except the ring
pointer, the sequence number and the occasion reference. AWVALID and WVALID
stay low while ``reg_dp_clear`` or the hard reset is asserted.
