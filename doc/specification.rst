Estragon-MIMO specification
===========================

Estragon-MIMO detects up to 16 uplink layers from 64 antennas. Sixteen slices
of four antennas each turn time-domain samples into frequency-domain resource
elements (REs), estimate the channel and form partial matched-filter and Gram
sums. The combining network adds the sixteen partial sums. The LDL^H engine
factors the regularized Gram matrix of every PRB, and the detection engine
solves every data RE against the factor of its PRB. The SINR unit, the
reciprocity calibration unit and the channel export unit are build options.

The ports and registers are specified in the interface document, the number
formats in the numerics document, and the internals of each unit in its own
unit document. This document fixes what passes between the units, the central
timeline, the RE schedule, the memories, the budgets, the error cases and the
resets.

Clock, reset and builds
-----------------------

The block has one clock, ``clk``, at 491.52 MHz (2,034 ps), and one
asynchronous active-low reset, ``rst_n``, released through a two-stage reset
synchronizer (``esm_rst_sync``). While ``rst_n`` is asserted every READY and
VALID output is low, so no port accepts a transfer. The memory behind the
AXI4 master must be reset with ``rst_n``, because a burst cut by the hard
reset cannot be completed.

Number the rising edges of ``clk`` from 1, starting with the first edge at
which ``rst_n`` is high. The synchronized reset is released after edge 2, and
the ports come up as follows:

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Port
     - First transfer
   * - ``s_axil_awready``, ``s_axil_wready``, ``s_axil_arready``
     - rise after edge 3, so a request presented from edge 1 on is accepted
       at edge 4
   * - ``m_axi_bready``
     - rises after edge 3 in the full build and stays low in the base build
   * - ``slot_strobe``
     - a strobe can be accepted at edge 3
   * - ``m_layer_tvalid``, ``m_sinr_tvalid``, ``m_axi_awvalid``,
       ``m_axi_wvalid``, ``s_axil_bvalid``, ``s_axil_rvalid``
     - low until the block has a beat or a response to send, which it has
       only after an accepted strobe or request

Three localparams in the build include file ``esm_build.vh`` enable the SINR
unit, the calibration unit and the export unit. Two builds ship. The full
build (``rtl/esm_full.f``) has all three and the base build
(``rtl/esm_base.f``) has none. Both builds have the same ports. A left-out
unit drives its outputs idle, its registers read as zero, and the ID register
reports which options are present.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 18 14 10 58

   * - Unit
     - Module
     - Instances
     - Job
   * - Register file
     - esm_regs
     - 1
     - AXI4-Lite slave, descriptor banks, table RAMs, counters, interrupt,
       datapath reset sequence
   * - Slot scheduler
     - esm_sched
     - 1
     - Central timeline, per-symbol control, RE control broadcast, backlog
       issue
   * - Ingest
     - esm_ingest
     - 16
     - Slot alignment, per-antenna gain, saturation, CP removal,
       misalignment check
   * - FFT
     - esm_fft
     - 16
     - Radix-2 front stage, two four-channel radix-2^2 SDF paths, reorder
       RAM, block floating point
   * - RE demapper
     - esm_demap
     - 16
     - Subcarrier-order readout, normalization, pilot and data split, RE
       buffer for pre-pilot data
   * - Channel estimator
     - esm_chest
     - 16
     - Pilot conjugate multiply, pilot hold RAM, despreading, smoothing,
       noise, H RAM
   * - Matched filter
     - esm_mf
     - 16
     - 32 complex MACs for H^H y per RE and H^H H per PRB
   * - Combining network
     - esm_comb
     - 1
     - 16-way pipelined sum with exponent alignment, tag check, noise sum
   * - LDL^H engine
     - esm_ldl
     - 1
     - Regularization, interleaved 16x16 LDL^H, reciprocals, pivot floor,
       factor RAM
   * - Detection engine
     - esm_det
     - 1
     - Forward substitution, diagonal scaling, back substitution, rounding,
       output queues
   * - SINR unit
     - esm_sinr
     - option
     - L^-1, diagonal of the regularized inverse, SINR stream
   * - Calibration
     - esm_cal
     - option
     - Response RAM, least-squares sweeps, correction RAM
   * - Export
     - esm_export
     - option
     - Calibrated channel per PRB to memory over the AXI4 master

``esm_slice`` contains one ingest, FFT, demapper, estimator and matched
filter. ``esm_top`` contains the register file, the scheduler, sixteen slices,
the combining network, the LDL^H engine, the detection engine and the
options.

``esm_skid`` (``rtl/common``) is a two-entry skid buffer with a
registered input ready. It is kept in both file lists and is not used in this
release.

What passes between the units
-----------------------------

Every signal named below is a port of the unit that drives it, with the unit
prefix of that unit. The field layouts are localparams in ``rtl/include``
(``esm_tag.vh``, ``esm_link.vh``, ``esm_desc.vh``, ``esm_factor.vh``,
``esm_tuser.vh``) and the fixed latencies are in ``esm_timing.vh``.

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - From, to
     - Signals
     - Content
   * - esm_regs to all
     - ``reg_desc0``, ``reg_desc1``, ``reg_active_bank``
     - Both descriptor banks as flat buses (``esm_desc.vh``) and the index
       of the active bank. A unit selects a bank with the bank bit that
       travels with its symbol.
   * - esm_regs to esm_sched
     - PRB table and pilot RAM read ports
     - The scheduler is the only datapath reader of the two table RAMs.
       Each answers one cycle after the request.
   * - esm_regs to units
     - ``reg_dp_clear``
     - Synchronous clear of every datapath unit during a datapath reset.
   * - units to esm_regs
     - event pulses
     - One pulse per counted event (table in the interface document).
   * - esm_sched to esm_regs
     - ``sch_bank_release``
     - The retiring bank is no longer read by any unit.
   * - esm_sched to ingest
     - ``sch_sym_*``
     - Symbol window: one pulse at the nominal first sample of every
       symbol, with the symbol number, slot number, CP length, FFT size,
       cadence, descriptor bank and symbol type.
   * - ingest to FFT
     - ``ing_*``
     - Body samples, one per cycle at most, antennas interleaved 0 to 3,
       with first and last sample markers, FFT size, symbol number, slot
       number and a symbol ok flag.
   * - FFT to demapper
     - reorder RAM read port
     - The demapper reads one bin (four antennas of 24-bit samples) every
       second cycle, with the four exponents and the symbol identity and
       ok flag of the symbol the RAM holds.
   * - esm_sched to demapper
     - ``sch_re_valid``, ``sch_re_tag``, ``sch_re_ctl``
     - One RE every second cycle at most: tag (``esm_tag.vh``) and RE
       control (``esm_tag.vh``): active subcarrier index, FFT bin, pilot
       value, comb position, layer mask and allocation boundaries of the
       PRB, RE buffer region, first and last markers.
   * - demapper to estimator
     - ``dmp_pilot_*``
     - Pilot and calibration REs: four 16-bit complex samples, four
       exponents, ok flag, tag and RE control, ``LAT_DMP`` cycles after the
       scheduler issued them.
   * - demapper to matched filter
     - ``dmp_data_*``
     - Live and backlog REs in the same form, ``LAT_DMP`` cycles after
       issue.
   * - estimator to matched filter
     - ``che_h_*``
     - The H matrix of one PRB for the Gram: eight consecutive words of
       eight 32-bit coefficients (word ``w`` holds antenna ``w/2``, layers
       ``8(w%2)`` to ``8(w%2)+7``), the PRB exponent and the noise partial,
       ``LAT_CHE_H`` cycles after the PRB's first pilot RE left the
       demapper.
   * - matched filter to estimator
     - H RAM read port
     - The matched filter loads a PRB's H from the H RAM (eight words) once
       per PRB of data REs.
   * - matched filter to combining
     - ``mf_link`` (``esm_link.vh``)
     - Per cycle: eight complex 24-bit lanes, exponent, tag, part index, ok
       flag, and on Gram part 0 the noise partial.
   * - esm_sched to combining
     - ``sch_cmb_*``
     - The expected tag and part of every link cycle, aligned to the link,
       and the PRB layer mask for Gram words.
   * - combining to LDL^H
     - ``cmb_gram_*``
     - Summed Gram words with exponent, noise sum with antenna count,
       layer mask, incomplete flag and tag.
   * - combining to detection
     - ``cmb_re_*``
     - Summed H^H y words with exponent, incomplete flag and tag.
   * - LDL^H to detection
     - factor RAM read port
     - Fourteen 512-bit words per PRB (``esm_factor.vh``), requested by PRB
       and bank.
   * - LDL^H to esm_sched
     - ``ldl_ready_*``
     - Number of PRBs of the current factor bank whose factor is written.
   * - esm_sched to detection
     - ``sch_pf_*``
     - Prefetch of the next data PRB (tag of its first RE), ``LAT_PREFETCH`` cycles before its
       first RE is issued. The matched filter loads H and the detection engine the factor.
   * - detection to esm_sched
     - ``det_bl_credit``
     - One pulse per backlog beat that leaves the backlog queue.
   * - LDL^H to SINR
     - ``sinr_fac_rd_*``, ``ldl_sinr_*``, ``ldl_ready_start``
     - A factor RAM read port that takes only cycles without a detection
       read or a queued LDL^H write, and a pulse at the start of each
       occasion's factors.
   * - calibration to slices
     - ``cal_run_*``
     - Active flag, step ``u`` and accumulation buffer of the calibration
       symbol in flight.
   * - readback multiplexer to slices
     - ``rb_req_*``, ``rb_pop_all``
     - Request broadcast (kind, bank, PRB, words) and one pop per slice.
   * - slices to readback multiplexer
     - ``rb_valid_all``, ``rb_data_all``, ``rb_exp_all``, ``rb_ok_all``
     - The head of each slice's readback FIFO.
   * - readback multiplexer to calibration and export
     - ``rb_rsp_*``
     - One word per cycle, slice and word index, kind, last flag.
   * - calibration to export
     - ``cal_cor_*``, ``exp_cor_*``
     - Correction reads of one buffer, the current buffer and its subband
       size, and the export's lock of the buffer it uses.

Timeline and lockstep
---------------------

Each input port carries four antennas interleaved (antenna 0 to 3), one
32-bit sample per TVALID. The cadence ``c`` of the active descriptor is the
number of cycles per port sample (1, 2 or 4). At 4096 points the nominal
cadence is 1, at 2048 it is 2 and at 1024 it is 4, and a cadence of 1 is
legal at any size.

The scheduler starts a slot timeline at every accepted ``slot_strobe``. The
nominal first sample of the slot (antenna 0, first CP sample of symbol 0) is
due ``SLOT_START_DELAY`` cycles after the cycle in which ``slot_strobe`` is
high. Symbol ``s`` occupies ``4 (CP_s + N)`` port samples, where ``CP_s`` is
entry ``s`` of the descriptor's CP table in samples per antenna. Symbol 0
normally has the long CP, but the table decides. With ``S_s`` the sum of
``4 (CP_k + N)`` over ``k < s``:

* the nominal first sample of symbol ``s`` is due in cycle
  ``t0 + c S_s``, where ``t0`` is the nominal first sample of the slot;
* ``T_s``, the cycle in which the last body sample of symbol ``s`` (antenna
  3) is due, is ``t0 + c (S_s + 4 (CP_s + N)) - c``;
* the readout of symbol ``s`` starts at ``T_s + R_N``, with ``R_N`` from
  ``esm_timing.vh`` (2,256, 4,304 and 8,400 at 1024, 2048 and 4096 points).

The slot ends at ``t0 + c S_14``. A strobe that arrives more than
``SLOT_START_DELAY`` cycles before the current slot ends is early: it is
ignored and counted. A back-to-back strobe therefore arrives exactly
``SLOT_START_DELAY`` cycles before the end. A slot whose strobe does not come
leaves the timeline idle after its last symbol.

Each slice's ingest and FFT run on their own port's samples. A port may lead
or lag the central timeline by up to 64 cycles (``PORT_SKEW_MAX``). Ingest
accepts a symbol whose first-sample marker (``tuser[0]``) arrives within 64
cycles of the symbol window pulse and whose symbol number (``tuser[4:1]``)
matches the window's. Because a leading port's marker is matched when the
window pulse arrives, the CP of every symbol must span the lead: at least
``64 / c + 1`` samples per antenna. Everything after the FFT reorder RAM runs in lockstep on
the central timeline, so the combining network sees the same RE from every
slice in the same cycle. Slice control never depends on slice data. A slice
whose symbol is missing or misaligned still takes part in every cycle with
zero data and a cleared ok flag.

A missing slice must not bias detection silently. A slice that misses any
pilot symbol of an occasion writes zero H and a zero noise share for that
occasion, so the Gram, the matched filter and the noise estimate all exclude
its antennas and the factor is exact zero-forcing over the remaining antennas.
A slice that misses a data symbol after its occasion leaves the Gram
inconsistent with the matched filter for that symbol. The combining network
ORs the inverted ok flags into the incomplete flag, every RE of that symbol
carries the incomplete flag in TUSER, and the event is counted. Masked
antennas are zeroed at ingest and count as absent everywhere, calibration
included.

FFT
---

The FFT starts with a radix-2 decimation-in-frequency butterfly whose N/2
delay per antenna sits in SRAM. During the second half of the symbol the sum
output feeds path A and the difference output, rotated by ``W_N^n``, feeds
path B. Each path is a four-channel interleaved radix-2^2 SDF of N/2 points,
so path A yields the even bins and path B the odd bins. Both paths start their
output at ``T_s`` and, because they advance every cycle while draining,
finish at about ``T_s + 2N``. Input samples with odd index are negated, so bin
order is subcarrier order (bin ``N/2`` is DC).

Both paths write the reorder RAM, banked by even and odd bin, one word holding
the four antennas of one bin. The reorder RAM is single-buffered: the readout
of symbol ``s`` ends before the paths of symbol ``s+1`` begin writing at
``T_{s+1}``. This holds within a slot at every size and legal cadence, and
across a slot boundary the commit check below keeps it.

RE schedule after the FFT
-------------------------

The post-FFT datapath moves one RE (four antennas) every two cycles. The
scheduler starts the readout of symbol ``s`` at ``T_s + R_N`` and walks the
active subcarriers ``k = 0`` to ``12 n_PRB - 1`` in order, RE ``k`` in cycle
``T_s + R_N + 2k``, reading FFT bin ``first_bin + k``. RE ``k`` belongs to
PRB ``k / 12`` and has subcarrier ``k % 12`` within it. The readout of a
symbol therefore always occupies the same cycles relative to ``T_s``,
whatever the masks or allocation.

.. list-table::
   :header-rows: 1
   :widths: 34 14 52

   * - Symbol
     - Tag kind
     - Readout goes to
   * - data after a pilot occasion (live)
     - LIVE
     - matched filter, combining, detection, layer output
   * - data before the slot's first occasion (at most three)
     - PRE_PILOT
     - RE buffer region 0, 1 or 2 in order of appearance
   * - first pilot symbol of a two-symbol occasion
     - PILOT_FIRST
     - estimator and its pilot hold RAM
   * - last pilot symbol of an occasion
     - PILOT_LAST
     - estimator, H RAM, Gram in the matched filter, combining, LDL^H
   * - calibration
     - CAL
     - estimator and calibration accumulation (full build)
   * - empty
     - none
     - nothing is read

In a slot with at least one occasion, a data symbol before the first occasion
goes to the RE buffer and is detected later from the factor of that occasion,
and a data symbol after an occasion is live against the latest occasion. In a
slot without an occasion, every data symbol is live against the latest
occasion of an earlier slot, and the detection engine drops it when that
factor is not valid.

Live latency
~~~~~~~~~~~~

The path from the readout to the layer output has a fixed latency, so the
beat of RE ``k`` of a live data symbol is due in cycle ``T_s + L_N + 2k``.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - FFT size
     - ``R_N``
     - ``L_N``
   * - 1024
     - 2,256
     - 2,564
   * - 2048
     - 4,304
     - 4,612
   * - 4096
     - 8,400
     - 8,708

While the layer stream is not held off (TREADY high whenever a beat is
presented, live or backlog), every beat of a live data symbol must leave in the 32-cycle
window from ``T_s + L_N + 2k - 16`` to ``T_s + L_N + 2k + 15``, whatever the
masks, allocations and data. The beats of a PRB do not leave exactly two
cycles apart, because the detection engine holds the PRB's 12 REs to find
its exponent and then sends one beat per cycle, so the beats of a PRB leave
up to 11 cycles off the two-cycle grid. A backlog beat that is held off
delays the live beats behind it too, because the arbiter switches only at
the end of a PRB packet. Backlog beats and symbols
cut by a drop, a datapath reset or the hard reset are not bound by the
window. At 4096
points with 273 PRBs the last beat is due in ``T_s + 15,258`` and leaves by
``T_s + 15,273``, inside the 17,700-cycle budget.

``L_N - R_N`` (308 cycles) follows from the latencies that the unit documents
give. RE ``k`` is RE ``j = k % 12`` of its PRB, and its beat reaches the layer
stream ``313 - j`` cycles after its readout in ``T_s + R_N + 2k``:

.. list-table::
   :header-rows: 1
   :widths: 44 14 42

   * - Step
     - Cycles
     - Source
   * - demapper, readout to matched filter
     - 6
     - ``LAT_DMP``, RE demapper
   * - matched filter to link, part 0
     - 8
     - ``LAT_MF_RE``, matched filter (Link timing)
   * - link, part 1
     - 1
     - matched filter (Link timing)
   * - combining network
     - 10
     - ``LAT_CMB``, combining network
   * - detection input, pairing and block exponent
     - 6
     - detection engine (Pipeline and memories)
   * - 15 forward stages, the scaling and 15 back stages
     - 248
     - detection engine, 8 cycles a stage
   * - solution register
     - 1
     - detection engine
   * - peak
     - 4
     - detection engine
   * - hold until the PRB exponent is known
     - ``23 - j``
     - detection engine
   * - hold read, shift and rounding
     - 3
     - detection engine
   * - output queue and register FIFO
     - 3
     - detection engine (Output latency)
   * - arbiter
     - 0
     - detection engine (Output latency)
   * - total, RE ``j`` of a PRB
     - ``313 - j``
     -

The 12 beats of a PRB therefore leave 313 (RE 0) down to 302 (RE 11) cycles
after their readouts. With ``L_N - R_N = 308`` RE ``j`` leaves ``5 - j``
cycles from ``T_s + L_N + 2k``, from 6 cycles before to 5 after, which puts
the PRB in the middle of the window from -16 to +15 with 10 cycles to spare
on either side. The last beat at 4096 points with 273 PRBs (RE 11 of PRB 272)
thus leaves in ``T_s + 15,252``. The figures hold at every FFT size, because
everything after the readout runs on the same schedule. ``make test
TESTS='^(top_one_symbol|top_cadence2|top_full_4096)$'`` measured 302 to 313
cycles from ``T_s + R_N + 2k`` at 1024, 2048 and 4096 points, as derived,
and the last beat of ``top_full_4096`` in ``T_s + 15,252``.
``top_random_v3_4096_s9_ready`` measured the same range with random masks
and allocations at 1024 and 4096 points.

Pilots
~~~~~~

Pilots sit on a comb of 2 or 4 (``comb4``). Layer ``l`` uses comb offset
``o_l``, frequency code ``f_l`` and time code ``t_l`` from the descriptor.
The pilot REs of offset ``o`` are the active subcarriers ``k`` with
``k % C = o``. Their pilot index is ``i = k / C``, counted from the carrier's
first active subcarrier, and the frequency cover code of layer ``l`` has sign
``(-1)^(f_l i)``. The time cover code has sign ``(-1)^(t_l u)`` in pilot
symbol ``u`` (0 or 1) of a two-symbol occasion. With ``tcode_en`` clear, the
transmitters send no time code, the two symbols of an occasion are averaged
and ``t_l`` is ignored. Pilot values
come from the pilot RAM page that the descriptor gives the symbol, entry
``k``. Every layer of the mask must have a distinct (offset, frequency code,
time code) triple, which the commit checks.

Despreading never runs across a PRB edge. In comb 4 each offset has three
pilots per PRB (numbered 0, 1 and 2 within the PRB) and is despread with the
overlapping pairs (0, 1) and (1, 2). In
comb 2 each offset has six pilots per PRB, despread with the pairs (0, 1),
(2, 3) and (4, 5). Within a PRB the signs of a pair follow the global pilot
index, so a transmitter and the estimator agree in every PRB whatever the
parity of the PRB's first pilot.

Allocations and smoothing
~~~~~~~~~~~~~~~~~~~~~~~~~

Each PRB has a 32-bit PRB table entry per descriptor bank: the layer mask
(bits 15:0) and the allocation boundary bits (bits 31:16). Boundary bit ``l``
set means that a new allocation of layer ``l`` starts at this PRB, so that two
users that hold the same layer in adjacent PRB ranges are never mixed. An
allocation of layer ``l`` is a maximal run of PRBs with mask bit ``l`` set,
split before every PRB whose boundary bit ``l`` is set.

The estimator smooths the per-PRB raw estimates of each layer with a 7-tap
FIR across PRBs, evaluated at every PRB in the allocation. Taps never reach
outside the allocation: with ``dl`` the number of PRBs of the allocation to
the left of PRB ``P`` and ``dr`` the number to the right, each limited to 3,
the coefficient set ``4 min(dl,3) + min(dr,3)`` is used, and taps beyond the
allocation multiply zero. Set 15 is the interior set. The band edges are
allocation edges like any other. The noise residual of a PRB uses only the
PRB's own pilots.

Layer mask of a data RE
~~~~~~~~~~~~~~~~~~~~~~~

A data RE is detected with the layer mask of the occasion whose factor it
uses, because that is the mask the factor was built for. This is the layer
mask (bits 15:0) of the PRB table entry in the descriptor bank that was active
during the last pilot symbol of that occasion. TKEEP and the output follow the
same mask. A slot without an occasion uses the factor of an earlier slot, so
its commit must keep the carrier and the layer masks of the descriptor it
follows (see "PRB table check" below). In every sequence of accepted commits
the factor's mask therefore equals the mask of the data symbol's own
descriptor bank.

The hardware uses the factor's mask. The detection engine takes it from the
meta word of the factor record and uses it for the solution, for TKEEP and
to decide whether a PRB produces a packet. The scheduler still reads the data
symbol's own PRB table entry, but only to count the credits of a backlog PRB,
which relies on the two masks being equal.

Matched filter and links
~~~~~~~~~~~~~~~~~~~~~~~~

The matched filter's 32 complex MACs compute H^H y (16 outputs, 64 products)
for every data RE in two cycles, part 0 holding layers 0 to 7 and part 1
layers 8 to 15, and the upper triangle of H^H H (136 entries, 544 products)
in 17 cycles per PRB during the last pilot symbol, entries in row-major order
of the upper triangle, eight per part. A PRB period is 24 cycles, so the
matched filter is free seven cycles in every PRB period of a pilot symbol.

Live REs reach the link ``LAT_DMP + LAT_MF_RE`` cycles after issue. The Gram
of PRB ``P`` reaches the link ``LAT_DMP + LAT_CHE_H + LAT_MF_GRAM`` cycles
after the issue of PRB ``P``'s first pilot RE. The scheduler keeps backlog
issue out of the windows in which either can occur.

Combining network
~~~~~~~~~~~~~~~~~

The combining network is a four-level tree with exponent alignment at each
node and a fixed latency ``LAT_CMB``. It compares every slice's tag and part
with the scheduler's own expected tag and part for that cycle. A slice that
disagrees, or whose valid bit is low while the expected word is valid,
contributes nothing (mantissa zero, empty exponent), the incomplete flag is
set on the combined word, the event is counted once per cycle and raises the
tag error status. A slice whose ok flag is clear contributes its zero data
normally and sets the incomplete flag of an RE word. For Gram words the ok
flags are not ORed in, because a slice that missed a pilot already
contributes zero H. The noise partials and the antenna counts of Gram part 0
are summed, and the noise is normalized by the number of valid unmasked
antennas in the LDL^H engine.

Backlog and output
------------------

The windows in which the matched filter is claimed by the timeline are fixed:
the live readout windows, the last-pilot windows (from the first pilot RE
issue to the last Gram) and the calibration windows. The scheduler issues
backlog REs from the RE buffer in whole PRBs, symbol by symbol and in
subcarrier order, only for PRBs whose factor is ready, only while the backlog
queue has credit for the whole PRB, and only outside these windows. It stops
issuing one PRB period before a window starts and resumes ``BACKLOG_GUARD``
cycles after a pilot or calibration window ends. Live REs therefore never
wait, and the matched filter and the combining input are never claimed twice
in one cycle. Backlog REs are issued at one RE every two cycles, the rate of
the detection engine.

The layer output carries one RE of 16 layers per beat. Every PRB that has at
least one layer is one packet of 12 beats, TLAST on the beat of subcarrier
11. Within a symbol, REs leave in subcarrier order. Live and backlog packets
interleave only at packet boundaries.

The skid budget of the layer stream is 256 cycles. A single hold-off of up
to 256 cycles, with TREADY high whenever a beat is presented before and after
it, must lose no live beat at any phase of the PRB bursts. The live queue is
used by live beats alone and holds 144 beats (12 PRBs) for this budget, plus
the entry of the null beat (below). The detection engine writes the 12 live
beats of a PRB on consecutive cycles, one PRB every 24 cycles, so 11 PRBs
(132 beats) arrive within 256 cycles of a PRB's first beat. The queue also
covers a hold-off that begins inside a backlog packet with live beats
already queued behind it, which an earlier short hold-off can bring about.
That packet delays the live beats by up to 12 more cycles, and the queue
presents a beat three cycles after its write, so up to 139 live beats can
wait.

The backlog queue holds at least 160 beats and is credit-based, so
backpressure stalls the backlog issue and never drops it. The output arbiter
switches between the queues only after a TLAST beat and serves the live queue
first.

When a live beat finds the live queue full, that beat and the rest of its
symbol are dropped, the symbol is counted once, and the next symbol starts
normally. If the dropped beat was not the first of its PRB, the packet is
closed by a null beat (TKEEP zero, TLAST, dropped flag in TUSER) for which one
live queue entry is always kept free, so the packet already started ends and
the arbiter has its boundary. A data symbol whose factor is not valid (no
occasion, or the factor bank was not written) is dropped and counted. Data REs
of a PRB with no layers produce no beat. Backlog still undrained when the next
slot needs its RE buffer region is discarded and counted.

Each PRB's output exponent comes from the peak of its 12 detected REs, so the
detection engine holds one PRB before rounding to 16 bits.

The order between live and backlog packets is free. It depends on when
factors become ready and on backpressure, and a consumer must sort by the
symbol, PRB and backlog fields of TUSER. Live packets leave in symbol order
and, within a symbol, in PRB order, and so do backlog packets.

Memories and banks
------------------

.. list-table::
   :header-rows: 1
   :widths: 20 14 36 30

   * - Memory
     - Where
     - Size
     - Use
   * - FFT delay lines
     - each slice
     - about 24,600 samples
     - front stage and the two paths
   * - Reorder RAM
     - each slice
     - 4,096 bins x 4 antennas x 48 bits
     - even and odd banks
   * - RE buffer
     - each slice
     - 3 regions x 3,276 REs x 4 antennas x 32 bits, with exponents
     - one region per pre-pilot symbol
   * - Pilot hold RAM
     - each slice
     - 3,276 REs x 4 antennas of products
     - first symbol of a two-symbol occasion
   * - H RAM
     - each slice
     - 2 banks x 273 PRBs x 64 coefficients x 32 bits, with exponents
     - one bank per pilot occasion
   * - Factor RAM
     - esm_ldl
     - 2 banks x 273 PRBs x 14 words x 512 bits
     - one bank per pilot occasion
   * - Descriptor banks
     - esm_regs
     - 2 banks of registers, PRB table and 4 pilot pages
     - swap only at a slot strobe
   * - Output queues
     - esm_det
     - live 144 beats (plus the null-beat entry), backlog 160 beats
     -

The H RAM bank and factor bank of an occasion are chosen by the occasion's
``hbank`` bit, which alternates with every occasion, across slots too. The
first occasion after the hard reset or a datapath reset uses bank 0. A bank
is rewritten only after its backlog, SINR and export readers are done or have
been aborted and counted. The writers never wait, because the antenna path
never stalls, so each reader aborts by its own rule:

* the backlog of a bank is discarded and counted when the readout of the
  next occasion's last pilot symbol in that bank is launched, before the
  estimator writes H and well before the LDL^H engine writes factors, so a
  backlog RE only reads the H and factors of its own slot's occasion;
* the SINR unit drops and counts the rest of an occasion when the LDL^H
  engine starts the next occasion in its bank (see the SINR unit);
* the export unit counts every PRB that the pilot REs of the next occasion
  in its bank have overtaken, and requests none of them (see Export).

Descriptor banks
~~~~~~~~~~~~~~~~

Software writes the shadow bank and commits it. At a slot strobe a committed
shadow becomes active and the bank that was active becomes retiring. Without a
committed shadow the active descriptor carries into the next slot. Every
symbol carries its descriptor bank bit through the pipeline, and every unit
that reads descriptor fields by that bit reports per bank whether it still
holds work that will read them. A retiring bank is released to software as
the new shadow when the scheduler has passed its last symbol and no unit
holds it any more (the scheduler's readout, issue, link words and backlog,
the slices' ingest, demapper, calibration accumulator and estimator, the
LDL^H engine and the calibration unit), or at once by a datapath reset. No
unit reads a bank after its release until it becomes active again.

The factor bank of an occasion is valid PRB by PRB once written. Valid bits
are cleared by the hard reset and by the datapath reset, so a data symbol that
refers to a bank never written since is dropped and counted.

A commit is checked before it is accepted. A failing commit returns SLVERR and
leaves a status code (the interface document lists the codes). The checks are:

* a legal FFT size, a cadence of 1, 2 or 4, ``1 <= n_PRB``,
  ``12 n_PRB <= N`` and ``first_bin + 12 n_PRB <= N``;
* the readout fits its symbol with room for a port that leads by 64
  cycles: ``R_N + 2 * 12 n_PRB + 64`` is at most ``c 4 (CP_min + N)`` for
  the shortest symbol, so the next symbol's paths never write the reorder RAM
  before the readout has ended;
* at most three data symbols before the first occasion, at most two
  occasions, a two-symbol occasion in adjacent symbols, no data symbol
  between the two symbols of an occasion;
* a consistent pilot layer map: distinct (offset, frequency code, time code)
  triples, offsets below the comb, time codes only in two-symbol occasions
  with ``tcode_en``;
* the calibration reference antenna is unmasked;
* the transition from the descriptor it will follow (below);
* for a slot without an occasion, the same carrier and layer masks as the
  descriptor it will follow (below).

Transition check
~~~~~~~~~~~~~~~~

The new descriptor is checked against the descriptor that will be active
when the new slot starts (the active one at the time of the commit). With the
new slot's nominal first sample at cycle 0, the old slot's last symbol has
``T_13 = -c_old``, because the old slot ends where the new one starts. The
commit is accepted when both hold, each with a margin of 128 cycles for port
skew:

* the new slot's first symbol does not feed the FFT paths before the old last
  symbol has drained: ``c_new (4 (CP_0 + N_new) - 2 N_new) > T_13 + 2 N_old +
  128``;
* the new first symbol's paths do not write the reorder RAM before the old
  last symbol's readout ends: ``T_0(new) > T_13 + R_old + 24 n_PRB_old +
  128``.

Every transition between nominal cadences passes. A faster cadence after a
larger size can fail (4096 points followed by 1024 points at cadence 1) and is
rejected.

PRB table check
~~~~~~~~~~~~~~~

A descriptor with data symbols but no pilot symbol in its symbol type table
has no occasion, so its data symbols use the factor of the last occasion
before it. Its commit is refused (code 19, PRB_TABLE) when its carrier (``n_PRB`` and
``first_bin``) differs from that of the descriptor it will follow, or when the
layer mask (bits 15:0) of any PRB table entry from 0 to ``n_PRB - 1`` differs
from the same entry of that descriptor. The descriptor it will follow is the
one that the transition check uses. A descriptor with an occasion may change
its carrier and its table freely, and so may a descriptor without data
symbols (a calibration slot, for example).

A PRB table entry that was never written since the hard reset reads as zero,
in the datapath as in this check. After the hard reset the descriptor that
the first commit follows therefore has a zero carrier and a zero table, and a
first slot with data but without an occasion is refused unless its carrier and its table
are zero too. Such a slot has no factor to use.

The check takes the same fixed time as the other commit checks and has no
pending state. The register file keeps one flag per PRB entry, set while the
layer masks of that entry differ between the two banks. Every PRB table write
reads the old entry of its own bank and the entry of the other bank before it
writes, and updates the flag of its entry. Only the shadow bank is written,
and a write completes before the next write or command starts, so the flags
are current whenever a commit is checked. The check then reads the flags of
entries 0 to ``n_PRB - 1`` and compares the carrier fields.

Options
-------

Three localparams of the build include file leave out the SINR unit, the
calibration unit and the export unit. The readback bus is built when
calibration or export is.

SINR unit
~~~~~~~~~

The SINR unit reads every factor record of an occasion from the factor RAM
after the LDL^H engine has counted it, forms ``L^-1`` and the diagonal
``d_k`` of the inverse of the regularized Gram matrix ``A = G + sigma2 I``,
and reports for every active layer the regularized zero-forcing SINR
``1 / (sigma2 d_k) - 1`` as an int16 in units of 1/256 dB, saturated. A
SINR that is not positive is reported as -32768. ``sigma2`` is the
regularization that the LDL^H engine added to the diagonal, and it travels
in the meta word of the factor record with the slot number, the occasion
within the slot and the number of PRBs. The unit document fixes the
arithmetic bit by bit.

The stream carries one beat per PRB that has at least one layer, in PRB
order, with the floored flags of its factor in TUSER (a PRB with a floored
pivot still gets its beat). The beats of an occasion form one packet, and
TLAST is set on the beat of the occasion's last PRB. When that PRB has no
layer, a null beat (TKEEP zero, TLAST) closes the packet. The unit sustains
one 16-layer PRB every 24 cycles.

The SINR reads of the factor RAM take only cycles in which the detection
engine does not read the array and no record word waits to be written, so
they never delay either. Backpressure on the SINR stream stops the reads.
If the stream is held off until the LDL^H engine starts the next occasion in
the same bank, the PRBs not yet read are dropped, the bank is not read
again, an open packet is closed by a null beat, the drop is counted once per
occasion in ``CNT_SINR_DROP``, and the next occasion starts normally.

Readback bus
~~~~~~~~~~~~

Calibration and export read slice data over one readback bus. The central
readback multiplexer (``esm_rbmux``) broadcasts a request (kind, bank, PRB,
word count) to all sixteen slices. Each slice answers into its own readback
FIFO of ``RB_FIFO_DEPTH`` (16) words, each word 256 data bits, an int8
exponent and an ok flag, and the multiplexer pops the FIFOs in slice order,
slice 0 first, the requested number of words from each. It delivers one word
per cycle to the client that made the request, which must take every word.
Calibration goes before export. An H request asks eight words of each slice,
and at most two H requests are in flight, so no slice ever holds more words
than its FIFO. A calibration request asks ``4 S`` words (up to 32) of each
slice, which the slice produces as its FIFO drains, and it waits until no H
request is in flight. Because the clients take every word, a request always
completes without waiting on anything outside the block.

For an H request (``RB_KIND_H``) a slice reads the eight words of the PRB from
its H RAM bank, in the cycles in which neither the estimator writes nor the
matched filter reads the H RAM, so a readback never delays either of them.
Word ``w`` holds antenna ``4k + w/2`` of slice ``k`` and layers ``8(w%2)`` to
``8(w%2)+7``, one 32-bit coefficient each (I in the low half), and the
exponent is the slice's PRB exponent. For a calibration request
(``RB_KIND_CAL``) a slice sends its ``4 S`` calibration entries of one
accumulation buffer, described below.

Calibration
~~~~~~~~~~~

A calibration slot has calibration symbols (symbol type 3) in which one
antenna group (the four antennas of one slice) transmits a pilot from the
pilot RAM while every other slice receives. The four antennas of the group
transmit on the four comb offsets. Each group transmits in four calibration
symbols, and its antennas step through the four comb offsets from one symbol
to the next: in the group's symbol ``u`` (0 to 3), antenna ``a`` of the group
transmits the pilot value of active subcarrier ``k`` on every ``k`` with
``k % 4 = (a + u) % 4``. The responses of the four symbols are accumulated
together per subband, so both directions of every antenna pair are measured
over the same subcarriers and a path or chain delay does not turn into a
phase error of the correction.

The unit keeps a calibration symbol position ``p`` modulo ``4 G``, where
``G`` is ``CAL_CTRL.GROUPS`` (1 to 16, 0 counts as 16). Symbol ``p`` of this
cycle is transmitted by group ``p / 4`` in its step ``u = p % 4``. A write
of ``CAL_CTRL`` that changes ``ENABLE`` or ``GROUPS`` clears ``p``, and so do
the hard reset and the datapath reset. A write of ``CAL_CTRL`` that leaves
both fields as they were changes nothing in the calibration unit. Every
calibration symbol that begins while ``CAL_CTRL.ENABLE`` is set advances
``p`` by one when it ends, whether it was accumulated or skipped. A symbol
that is in flight at a write that clears ``p`` (one whose first RE comes in
the write's cycle included) leaves ``p`` at 0. Calibration symbols while
``ENABLE`` is clear are ignored and do not advance ``p``.

A calibration run is armed only at ``p = 0``, while ``ENABLE`` is set, no
calibration symbol is in flight and no completed run's solve waits. A
completed run waits from its last symbol until its solve starts, first for
the readback of its last group and then for the solver (see below).
A symbol is in flight from the cycle of its first RE, so a run never arms in
the cycle of a symbol's first RE. The run then takes the ``4 G`` symbols
``p = 0`` to ``4 G - 1``, so run symbol ``n`` is always symbol ``n`` of the
group cycle.

One rule decides whether a symbol is accumulated or skipped, whatever keeps
the run from arming. A calibration symbol is accumulated when a run is armed
in the cycle of its first RE. A calibration symbol whose first RE comes while
``ENABLE`` is set and no run is armed is skipped: it is not accumulated, it
counts once in ``CNT_CAL_SKIP``, it advances ``p`` like an accumulated symbol,
and ``CAL_EVENTS.SKIPPED`` is set until software writes 1 to it. A skip in
the cycle of a write that clears ``SKIPPED`` is counted and leaves ``SKIPPED``
set. A skip in the cycle of a write of ``CAL_CTRL`` that clears ``p`` is
counted too, and because the symbol is in flight at the write, it leaves
``p`` at 0.
Because a run arms only at ``p = 0``, every symbol after a skip up to the next
``p = 0`` is skipped too, so a skip never shifts the group order. A run is
never accumulated while an older solve waits.

Clearing ``ENABLE`` abandons a run in progress. A write of ``CAL_CTRL``
that sets ``ENABLE`` or changes ``GROUPS`` abandons it too when the write
finds ``p`` above 0 or a calibration symbol in flight, because it clears
``p``. A run that is armed at ``p = 0`` and has not begun a symbol stays
armed while ``ENABLE`` stays set. A write that changes neither field never
abandons a run, so software can rewrite ``CAL_CTRL`` with its own value or
acknowledge ``CAL_EVENTS`` in the middle of a run. A run whose last symbol
has ended is complete, and from then on only a datapath reset stops it or
its solve.

``CAL_STATUS.BUSY`` rises when the last symbol of a run ends, in the cycle in
which ``RUN_SYMBOL`` returns to 0, and stays high until the run's solve has
ended, which for a completed solve includes the correction write. It covers
both waits of the completed run and the solve without a gap, so you can poll
BUSY for 0 to find the end of a solve. A datapath reset clears it.

The calibration unit broadcasts the step, the accumulation buffer (the
group's parity) and an active flag to the slices. A symbol ends, and
``p`` and the broadcast advance, ``CAL_ADVANCE_DELAY`` (64) cycles after the
last calibration RE of the symbol was issued, so they are constant while any
RE of a symbol is in flight. A write of ``CAL_CTRL`` that abandons a run is
the exception: it clears the active flag at once, also in mid-symbol, and the
slices ignore the step and the buffer while the flag is clear.

The subbands come from the descriptor's ``D_CAL`` register: ``S`` subbands
(1 to 8) of ``SB_PRBS`` PRBs each, the last one possibly shorter, so PRB
``p`` is in subband ``p / SB_PRBS``. They, the reference antenna, the number
of sweeps and the antenna mask must stay the same through a run. The solve
uses the descriptor of the run's last calibration symbol: when the solve
starts, the unit copies these five fields (reference antenna, antenna mask,
number of sweeps, ``S`` and ``SB_PRBS``) from that descriptor into the solve
and uses only the copies until the solve ends, so a descriptor that becomes
active while the solve runs changes nothing in it.

Each slice accumulates, in every calibration symbol of an active run, one
complex sum per transmitting antenna ``a`` of the group, receiving antenna
``r`` of the slice and subband ``b``::

   A[a][r][b] = sum over u, k of (y_r,k * conj(p_k)) << e_r

where ``y_r,k`` is the demapped 16-bit RE of antenna ``r`` at subcarrier
``k``, ``e_r`` its FFT exponent in that symbol, ``p_k`` the 16-bit pilot
value and the sum runs over the subcarriers of subband ``b`` on which antenna
``a`` transmits. The sums are exact (at least 61 bits). A group uses
accumulation buffer ``g % 2``, and the first symbol of a group (``u = 0``)
overwrites the buffer's previous contents. A slice also keeps an ok flag per
buffer, set at the group's first symbol and cleared by any of its four
symbols whose ok flag is clear (missing or misaligned).

After a group's last symbol the calibration unit reads every slice's buffer
over the readback bus. Entry ``e = 4 b + a`` is word ``e``. Its lane ``r``
(bits ``48r+47:48r``) holds the int24 I (low) and Q (high) mantissas of
``A[a][r][b]`` and the exponent is the shift ``x`` (0 or more) that makes all
eight I and Q values of the entry fit int24: every value ``v`` is sent as
``floor(v / 2^x)`` and ``x`` is the smallest such shift. The ok flag of every
word is the slice's ok flag of that buffer. The words of the transmitting
group's own slice are read like any other and never used. The readback of
group ``g`` completes before group ``g + 2`` starts accumulating.

The unit keeps a valid bit for every pair of transmitting group and receiving
slice, the ok flag read back for it. A group whose four symbols were not all
received in the run (a run abandoned part-way) leaves its pairs invalid. A
pair of antennas enters the least-squares sums only when both directions are
valid, the two antennas are in different groups, and neither is masked. An
antenna is eligible when it is not masked, not flagged (see below) and not the
reference ``R``. At the end of a run the unit solves each subband in three
steps, with ``b_R = 1`` held throughout.

#. Phase 1. Every eligible antenna ``i`` outside ``R``'s group whose pair with
   ``R`` is valid starts from its own pair with the reference, the sweep
   formula with the reference term alone::

      b_i = h(i->R) conj(h(R->i)) / |h(R->i)|^2

   These antennas form the set ``P``, which is known from the valid bits and
   the mask before the solve.
#. Phase 2. Every other eligible antenna (the other antennas of ``R``'s
   group, and antennas outside it whose pair with ``R`` is invalid) starts
   through the phase-1 antennas, in ascending order::

      b_i = sum_{j in P} b_j h(i->j) conj(h(j->i)) / sum_{j in P} |h(j->i)|^2

   where both sums run over the ``j`` in ``P`` that form a valid pair with
   ``i``. When there is no such ``j``, ``b_i`` starts at 1.
#. Sweeps. The unit runs the configured number of Gauss-Seidel sweeps in
   ascending antenna order over all valid pairs::

      b_i = sum_j b_j h(i->j) conj(h(j->i)) / sum_j |h(j->i)|^2

   ``D_CAL.SWEEPS`` of 0 selects the default of 8 sweeps, and 1 to 15 give
   that number. Every sweep is followed by a common-mode correction, which
   scales the corrections of all rows ``E`` (the eligible antennas with a
   valid pair) by one complex factor per subband. With
   ``Q_ij = h(i->j) conj(h(j->i)) / sum_j |h(j->i)|^2`` and ``u_i`` the ``b_i``
   after the sweep::

      (A u)_i = u_i - sum_{j != R} Q_ij u_j            for i in E
      alpha   = sum_{i in E} conj(u_i) Q_iR / sum_{i in E} conj(u_i) (A u)_i
      b_i     = alpha u_i                              for i in E

   When the denominator of ``alpha`` is zero, ``alpha`` is 1. The sweeps
   alone shrink an error common to all non-reference corrections by only
   about the reference's share of each row (about 1/60) per sweep, and the
   correction removes that common error at once.

Before the start, the unit checks ``P``. When ``P`` is empty (the
reference has no valid pair with any eligible antenna outside its group), the
solve fails as a whole. No start or sweep runs, no correction is written and
the correction buffer is not switched, so the current corrections stay current
and the export keeps using them. ``CAL_DONE`` does not pulse,
``CNT_CAL_DONE`` and ``CNT_CAL_SAT`` do not count and ``CAL_EVENTS.SOLVED`` is
not set. ``CAL_STATUS.NO_ANCHOR`` is set by such a failed solve.

A solve also fails as a whole when the reference is silent in some subband
``b < S``: ``P`` is not empty, but ``Q_iR`` is zero, I and Q, for every ``i``
in ``P``, with ``Q_iR`` as the precompute leaves it in the unit's Q matrix
(the calibration unit's document gives its format). This is the case of a
dead reference antenna that is not masked, whose pairs are valid but carry no
signal. Every phase-1 start of that subband would be zero, and so would every
correction solved from it. The check is made when the precompute of the last
subband ends, before any start pass, and the failed solve ends there. It
behaves like a solve without an anchor, except that it sets
``CAL_STATUS.SILENT_REF`` instead of ``NO_ANCHOR``.

``NO_ANCHOR`` and ``SILENT_REF`` describe the last solve that ended. A solve
that fails sets the bit of its cause and clears the other, a completed solve
clears both, and the hard reset clears both. A failed solve reports
every antenna flagged (``CAL_FLAGGED0`` and ``CAL_FLAGGED1`` all ones) and
none saturated (``CAL_SATURATED0`` and ``CAL_SATURATED1`` zero), and its
valid bits and ``CAL_STATUS.EXCLUDED`` as a completed solve would. The failed
solve ends normally, so a waiting solve starts after it and the next run arms
as after a completed solve.

The numerics are those of the calibration unit's document. After the default
sweeps, every correction must be within 0.5 degrees and 0.05 dB of the
float64 least-squares solution of the same responses, that is, the fixed point
of the sweep formula, reached by running the sweeps in float64 until they
converge. The target applies from 10 to 35 dB SNR with 16 groups, per-chain transmit
and receive gains spread over +-6 dB each (the reference antenna's chains
included) with chain delays, one masked antenna, and the reference in group 0
or in another group. The error against the true chain ratios is reported as
well, and it keeps the residual of the subband averaging.

An excluded pair is reported in ``CAL_STATUS``, and an antenna left with no
valid pair keeps its previous correction and is flagged in ``CAL_FLAGGED0``
and ``CAL_FLAGGED1``, as is a masked antenna. A masked or flagged antenna
never enters a start, so a start path through it is routed around it.

A kept correction still belongs to the reference ``R'`` of the solve that
computed it, and the unit does not rescale it. It differs from the correction
against the current reference ``R`` by the factor that the older solve gave
``R``. Each correction of the current buffer therefore has a reference: a
solved antenna's is the solve's ``R``, a flagged antenna's is the reference
of the correction it keeps, and a correction of 1.0 that no solve computed
has none. Bit ``i`` of ``CAL_STALE0`` and ``CAL_STALE1`` is set when antenna
``i``'s corrections in the current buffer have a reference other than the
``R`` of the solve that made the buffer current. The bits change with
``CAL_DONE``. A failed solve and a datapath reset leave them as they are, and
the hard reset clears them. You can mask a stale antenna or run the
calibration again with the older reference.

Corrections are int20 I and Q with 14 fraction bits (1.0 is ``2^14``, the
range is -32 to ``32 - 2^-14``), taken from the int24 ``b`` with 18 fraction
bits as ``c = sat20(round_shift(b, 4))`` per component. The format holds chain
ratios of up to about +-24 dB against the reference. A correction whose I or
Q saturates in that conversion, or whose ``b`` saturated during the start or
the sweeps, is saturated: its antenna's bit is set in ``CAL_SATURATED0`` or
``CAL_SATURATED1`` for the last solve (OR over the subbands), and each
saturated correction (antenna and subband) counts once in ``CNT_CAL_SAT``. A
flagged antenna keeps its previous correction and is never counted as
saturated.

The corrections are double-buffered: a solve writes the buffer that is not
current and then makes it current, so an export never mixes two solutions.
While an export holds the other buffer, the write waits. A completed solve
pulses ``CAL_DONE`` in the cycle in which it switches the buffer, which
counts in ``CNT_CAL_DONE``, sets the sticky status bit and
``CAL_EVENTS.SOLVED``. ``SOLVED`` stays set until software writes 1 to it. Before the first solve every correction reads as 1.0. A
datapath reset abandons a run or a solve in progress and keeps the current
corrections, and the hard reset returns every correction to 1.0.

The reports of a solve are the valid bits of the calibration window,
``CAL_FLAGGED0`` and ``CAL_FLAGGED1``, ``CAL_SATURATED0`` and
``CAL_SATURATED1`` and ``CAL_STATUS.EXCLUDED``. They show the last solve that
ended and change together in the cycle in which a solve ends: with
``CAL_DONE`` for a completed solve, and when a failed solve ends. The
saturated corrections of a solve count in ``CNT_CAL_SAT`` only when it
completes, one per cycle from the cycle of ``CAL_DONE`` (at most 512
cycles), and a datapath reset after ``CAL_DONE`` does not stop that count. A
solve that a datapath reset abandons changes none of the reports and counts
nothing. The hard reset clears the reports.

Export
~~~~~~

When ``EXPORT_CTRL.ENABLE`` is set, the export unit copies every occasion's
H RAM bank, once the estimator has written its last PRB, from all slices to a
ring of ``R`` occasion regions (``EXPORT_CTRL.REGIONS``, 1 to 15, 0 counts as
1) through the AXI4 master. Region ``r`` starts at ``EXPORT_BASE + 4096 *
EXPORT_SIZE * r``, and the record of PRB ``p`` is the 4 KB at ``region + 4096
p``. Beat ``8k + w`` of the record (32 bytes at offset ``32 (8k + w)``) is H
word ``w`` of slice ``k``, so the record holds antenna ``m``'s sixteen
layers at offset ``64 m``, each coefficient a 32-bit word with I in the low
half. Every coefficient ``h`` of antenna ``m`` is multiplied by the current
correction ``c`` of antenna ``m`` in the PRB's subband of the solution::

   out = sat16((h * c + 2^18) >> 19), exponent = e_k + EXP_HEADROOM (5)

for I and Q separately, ``e_k`` being the slice's PRB exponent. Without a
calibration unit, or before the first solve, ``c`` is 1.0. The headroom
keeps every coefficient from saturating while the magnitude of ``c`` stays
below about 22.6 (27 dB, beyond the +-24 dB of the chains), whatever ``h``.
A larger correction with a coefficient near full scale can saturate an
output value, which is not counted. The PRBs are written in ascending order in bursts of ``EXP_BURST_BEATS`` (16) beats of
``awsize`` 5, INCR, so no burst crosses a 4 KB boundary, and records beyond
``EXPORT_SIZE`` are not written. After each record the unit writes the PRB's
32-byte exponent entry at ``EXPORT_EXP_BASE + 32 (EXPORT_SIZE r + p)`` as a
single beat: byte ``k`` the exponent of slice ``k`` after the headroom, bits
137:128 the slot number, bit 144 the occasion within the slot, bit 152 the
H bank, bit 153 set when a calibration solution was applied, and bits 191:160
the occasion sequence number, which counts exported occasions from the hard
reset. An export uses the correction buffer that is current when it starts,
for all its PRBs. The region advances by one for every occasion that the
export starts.

The estimator's rewrite of a bank is compared with the export's position PRB
by PRB. The export requests a PRB from the readback bus only when the W data
buffer has room for the whole record, so the readback of a PRB never waits
on the memory. When the last pilot symbol of a new occasion in the bank being
exported has issued the pilot REs of PRB ``p`` before the export requested
PRB ``p``, that PRB is overtaken: it is not written, counted once in
``EXPORT_ABORT``, and its exponent entry is not written. A PRB requested
before that is exported whole. An occasion that completes while an export is
running waits for it, and an occasion still waiting when a further one
completes is dropped, each of its PRBs counted as overtaken. Every write
response other than OKAY counts once in ``EXPORT_ERR``. ``EXPORT_POS`` shows
the region and PRB of the running export.

At a datapath reset the export stops requesting, finishes the burst it has
started with WSTRB zero for the remaining beats, takes every outstanding
write response and then reports quiet. No AWVALID or WVALID is raised while
``reg_dp_clear`` or the hard reset is asserted.

Budgets
-------

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Target
     - Path
     - Plan figure
   * - Latency, 4096, 273 PRBs, 16 layers, at most 17,700 cycles
     - FFT drain to ``T_s + 8,300``, readout from ``T_s + 8,400`` for 6,552
       cycles, demapper, matched filter, combining, detection and output
       302 to 313 (see Live latency)
     - last beat near ``T_s + 15,250``
   * - Latency spread, at most 32 cycles
     - fixed readout slots per subcarrier, the PRB hold of the detection
       engine
     - within the 32-cycle window of the live latency (see Live latency)
   * - Factor readiness, 16 layers, at most 2,500 cycles
     - smoothing look-ahead (96), estimator pipeline, Gram (17), combining,
       LDL^H queue and factoring
     - under 1,500
   * - LDL^H throughput
     - one 16-layer factor every 24 cycles, about 40 complex MACs
     - pivot chain hidden by interleaving at least 18 PRBs
   * - Detection
     - 240 complex multiplies per RE in two cycles
     - about 120 multipliers
   * - Accuracy, at least 40 dB
     - error vector of every layer against the float64 reference over the
       REs of PRBs without a floored pivot, 10 to 35 dB SNR, condition
       numbers up to 1,000
     - int28 combined lanes, 24-bit mantissas elsewhere

The float64 reference takes the same int16 port samples, transforms them
with numpy.fft, runs the same estimator in float (including the noise
estimate and the noise scale) and solves the regularized system with
scipy.linalg.cholesky and solve_triangular. The error of a layer is the energy
of the difference between the block's output (mantissa times ``2^exponent``)
and the reference over all measured REs of that layer, divided by the energy
of the reference. The condition number is that of the unregularized float
Gram matrix of the PRB's layers.

Error cases
-----------

.. list-table::
   :header-rows: 1
   :widths: 34 46 20

   * - Case
     - Outcome
     - Counter
   * - Port symbol marker outside its window, wrong symbol number, missing,
       or a new marker before the body ends
     - The symbol is dropped in that slice, which carries zeros and a
       cleared ok flag for it
     - MISALIGN (per slice)
   * - Port stops before the last body sample of a symbol
     - Ingest closes the symbol at ``T_s + 64`` and aborts it, and the slice
       carries zeros and a cleared ok flag for it. Each later symbol without
       a marker counts on its own.
     - MISALIGN (per slice)
   * - Body sample of a matched symbol whose type is not empty saturates
       at the gain
     - Saturated to the 16-bit range
     - SAT (per antenna)
   * - Early slot strobe
     - Ignored
     - STROBE_ERR
   * - Slice tag or part disagrees with the scheduler
     - Slice zeroed in that cycle, incomplete flag
     - TAG_ERR
   * - Slice ok flag clear in a data RE
     - Incomplete flag on the RE
     - INCOMPLETE (per symbol)
   * - Pivot below the floor
     - Clamped to the floor, flagged in the factor and TUSER
     - FLOOR (per PRB)
   * - Live beat finds the live queue full
     - Rest of symbol dropped, cut packet closed by a null beat
     - LIVE_DROP (per symbol)
   * - Data symbol without a valid factor
     - Symbol dropped
     - NO_FACTOR (per symbol)
   * - Backlog undrained when its RE buffer region is needed
     - Remaining backlog of that symbol discarded
     - BACKLOG_DISCARD (per symbol)
   * - Detected value saturates at 16 bits
     - Saturated
     - OUT_SAT (per beat)
   * - Input sample during a datapath reset
     - Discarded
     - RESET_DISCARD (per sample)
   * - Failing commit
     - SLVERR, bank stays writable
     - status code

Resets
------

The hard reset ``rst_n`` returns every unit to its reset state, including
the register file, and drops every transfer in flight (see the clock section).

The datapath reset is requested by a register bit and reported by a done
status bit. It proceeds in this order:

1. Intake stops at once. Ingest discards input samples and counts them until
   the reset ends.
2. Each master port is brought to a clean boundary. The layer and SINR
   streams keep a pending beat valid until it is accepted, then close an open
   packet with one null beat (TKEEP zero, TLAST, flush flag in TUSER). The
   export master completes any AXI4 burst it has started, with the remaining
   beats at WSTRB zero, and waits for its write responses.
3. Every unit except the register file is cleared synchronously by
   ``reg_dp_clear`` for 16 cycles. Retiring descriptor banks are released,
   the configuration stays intact, and counters keep their values.
4. Done is set. The next slot strobe starts a new timeline.

The AXI4-Lite port stays up throughout. No stream beat is accepted or
presented while ``reg_dp_clear`` is asserted.
