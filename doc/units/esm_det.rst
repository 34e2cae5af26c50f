Detection engine (esm_det)
==========================

The detection engine solves every data RE against the LDL^H factor of its
PRB. For the matched-filter vector ``b`` of an RE it computes
``x = L^-H D^-1 L^-1 b`` in three steps (forward substitution ``L z = b``,
diagonal scaling ``w = D^-1 z`` and back substitution ``L^H x = w``), holds
the 12 REs of a PRB to find the PRB's output exponent, rounds the layers to
int16 I and Q and writes one beat per RE into the live or the backlog queue.
An arbiter sends the queues' packets to the layer stream.

The solver is a pipeline that takes one RE every two cycles, the rate of the
combined RE words (part 0 and part 1 on consecutive cycles). Every
substitution step is one pipeline stage with its own multipliers, so live and
backlog REs never wait inside the engine. Backpressure acts only at the
queues. A stage updates half of its elements in the first cycle of an RE and
the other half in the second, so each three-stage complex multiplier (int32 by
int24, int25 in the scaling) serves two elements. A stage that updates ``n`` elements has
``ceil(n / 2)`` multipliers: 64 for the forward pass, 64 for the back pass and
8 for the scaling, 136 in all.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 26 8 14 52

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
     - synchronous clear of all control state, queues included
   * - ``sch_pf_valid``, ``sch_pf_tag``
     - in
     - 1, 32
     - prefetch of a PRB: tag of its first RE
   * - ``det_fac_rd_en``, ``det_fac_rd_bank``, ``det_fac_rd_prb``
     - out
     - 1, 1, 9
     - factor read request, one cycle after the prefetch
   * - ``ldl_fac_valid``, ``ldl_fac_idx``, ``ldl_fac_word``
     - in
     - 1, 4, 512
     - the 14 factor words of the request
   * - ``cmb_re_valid``, ``cmb_re_part``, ``cmb_re_tag``, ``cmb_re_lanes``,
       ``cmb_re_exp``, ``cmb_re_incomplete``
     - in
     - 1, 5, 32, 448, 8, 1
     - combined RE words (esm_comb), lane ``j`` at ``[56j +: 56]``, I in the
       low 28 bits
   * - ``m_layer_tdata``, ``m_layer_tkeep``, ``m_layer_tuser``,
       ``m_layer_tlast``, ``m_layer_tvalid``
     - out
     - 512, 64, 40, 1, 1
     - layer stream (interface document, layer TUSER table)
   * - ``m_layer_tready``
     - in
     - 1
     - layer stream handshake
   * - ``det_bl_credit``
     - out
     - 1
     - pulse, one backlog queue entry is free again
   * - ``reg_flush_req``
     - in
     - 1
     - level, close the stream and stop
   * - ``det_quiet``
     - out
     - 1
     - level, the stream is closed and idle after a flush
   * - ``evt_live_drop``, ``evt_no_factor``, ``evt_out_sat``
     - out
     - 1
     - event pulses

Factor prefetch
---------------

Every ``sch_pf_valid`` pulse starts a factor read one cycle later, for the
PRB and the ``hbank`` bit of ``sch_pf_tag``. The PRB takes the next of 16
factor slots, in ring order. The L and ``D^-1`` words are collected in a
record register, and once the meta word is in, the engine derives the per-PRB
constants listed under Numerics and writes the slot: the mask, flags and
``d_max`` into small slot registers, and every stage's coefficients into that
stage's own coefficient RAM. A stage's RAM has 32 words, one per slot and
half, each holding the coefficients and shifts of the elements that the stage
updates in that half. The factor RAM returns word ``w`` of the record
``5 + w`` cycles after the read request, so the slot is written 23 and 24
cycles after the prefetch, well before the first RE arrives 48 cycles after
it. The bound checker of ``esm_det_factor`` asserts that the slot of every
prefetch is written before the engine takes its tag from the queue.

The slot of a PRB is rewritten 16 prefetches later. Prefetches are at least
24 cycles apart (one PRB period, a checker assertion watches it), so this is
at least 406 cycles after the PRB's own prefetch, and the PRB's last RE has
left the solver 325 cycles after its prefetch. The slots need no handshake.
The ring holds several PRBs because the solver pipeline is deeper than a PRB
period and every stage reads the coefficients of the slot of the RE it
holds.

The prefetch tags also wait in a four-entry queue. When part 0 of an RE with
subcarrier 0 arrives, the engine takes the next prefetch tag from the queue,
and the RE uses that prefetch's slot if the tags are equal. The other REs of
the PRB use the same slot. The queue is popped from a register in the cycle
after the head is taken, the cycle of part 1, so a taken tag stays in the
queue for one cycle more. No prefetch is refused for that, and the bound
checkers of ``esm_det_align`` and ``esm_det_factor`` assert both rules (the
head is not taken in the cycle of a pop, and the queue is never full when a
prefetch arrives).

The engine reads the factor record as follows (``esm_factor.vh``):

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Word, bits
     - Content
   * - 0 to 11
     - strictly lower entries of ``L`` in column order: entry ``n`` (column
       ``j``, row ``i > j``, ``n = sum_{c<j} (15 - c) + i - j - 1``) in word
       ``n / 10`` at bits ``48 (n % 10)``, I in the low 24 bits, Q in the
       high 24 bits, value ``m * 2^c_j``
   * - 12
     - ``D^-1`` entry ``k`` at bits ``32 k``: uint24 mantissa in bits 23:0,
       int8 exponent ``d_k`` in bits 31:24
   * - 13, ``[8j +: 8]``
     - column exponent ``c_j`` (int8), ``j`` = 0 to 14
   * - 13, ``[143:128]``
     - layer mask of the PRB
   * - 13, ``[159:144]``
     - per-layer pivot floor flags
   * - 13, bit 160, bit 161
     - factor valid, Gram incomplete

Bits 127:120 of word 13 are not used by the engine.

Numerics
--------

All mantissas are two's complement, and complex values are handled
component by component. For every RE the engine keeps one exponent for the
whole vector.

Input
~~~~~

The two RE words carry int28 components ``m_l`` with the exponent ``e_0``
for layers 0 to 7 and ``e_1`` for layers 8 to 15 (the combined lane format of
the numerics document). Components of layers outside the factor mask are taken
as 0. The engine gives each RE its own block exponent from its peak, so that
the largest active component fills 28 of the 31 magnitude bits of int32 and
three bits of headroom remain for the growth in the substitution.

For word ``p`` let ``P_p`` be the bitwise OR of ``c`` for every active
component ``c`` of the word that is at least 0 and of ``-1 - c`` (the bitwise
complement) for every one that is negative, and let ``n_p = e_p +
bitlen(P_p)``. The vector exponent is ``e_z = max(n_0, n_1) - 28``, and every
component becomes

``z_l = round_shift(m_l, e_z - e_p)`` for ``e_z - e_p > 0``, and
``m_l * 2^(e_p - e_z)`` otherwise, as int32.

Because ``bitlen(P_p) <= 27`` and ``bitlen(P_p) + e_p - e_z <= 28``, the word
with the larger ``n_p`` is shifted left by at least one bit and keeps all 28
bits, no component exceeds 28 magnitude bits, and no left shift loses a bit.
The other word is shifted right only where ``e_p < e_z``, and then loses the
bits below the LSB ``2^e_z`` with one rounding. A right shift of 31 or more is taken as 31, which leaves the result unchanged
(it is 0 for every int28 value from a shift of 28 on). An RE whose active
components are all 0 gives ``z = 0``.

Substitution stages
~~~~~~~~~~~~~~~~~~~

The column shift of column ``j`` is ``s_j = min(max(-c_j, 0), 63)``. A
positive ``c_j`` is outside the operating range. One substitution update of
element ``i`` by pivot ``k`` with coefficient ``a`` and shift ``s`` is

``v_i = sat(v_i - round_shift(a * v_k, s), 32)``

where ``a * v_k`` is the exact complex product (int24 by int32) and
``round_shift(p, 0) = p``.

* Forward substitution has stages ``k = 0`` to 14, in that order. Stage
  ``k`` updates every ``i > k`` with ``a = L_ik`` and ``s = s_k``.
* Back substitution has stages ``k = 15`` down to 1. Stage ``k`` updates every
  ``i < k`` with ``a = conj(L_ki)`` and ``s = s_i``.

Every update of a stage uses the values that the stage received, so the
order within a stage does not matter.

Diagonal scaling
~~~~~~~~~~~~~~~~

With ``d_max`` the largest ``D^-1`` exponent ``d_k`` over the layers of the
mask, each element is scaled by its reciprocal pivot (uint24 mantissa
``r_k``) with the shift ``t_k = min(max(23 + d_max - d_k, 0), 63)``:

``w_k = sat(round_shift(z_k * r_k, t_k), 32)``

Back substitution starts from ``w`` and produces ``x`` with the vector
exponent ``e_x = e_z + d_max + 23``.

Output exponent and rounding
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For each RE, ``p`` is the largest ``mag(x_l)`` over the layers of the mask,
and ``n = e_x + bitlen(p) - 15``. The PRB exponent is
``E = min(max(max_RE n, -128), 127)``, the largest ``n`` of its 12 REs. Each
active layer of an RE is output as

``o_l = sat(round_shift(x_l, E - e_x), 16)`` for ``E - e_x > 0``, and
``sat(x_l * 2^(e_x - E), 16)`` otherwise,

with a right shift of 40 or more taken as 40 and a left shift of 17 or more
taken as 17. Both limits leave the results unchanged, because a larger right
shift of an int32 still gives 0 and a larger left shift of a nonzero value
still saturates. A beat in which any active component saturated pulses ``evt_out_sat``
once. Layers outside the mask are zero.

Accuracy
~~~~~~~~

Inside the solver every element takes one rounding at the input and at most
15 rounded updates in the forward pass, and at most 15 rounded updates and the
rounding of the scaling in the back pass. Each rounding is at most half an
LSB, so each pass adds at most 8 LSBs of its own format per element. You can check the output against the float64
solution ``x = A^-1 b`` of the reconstructed factor (``A = L D L^H`` from the
record's quantized entries and ``b`` from the RE words). Every active
component is within

``2^E + 8 (||A^-1||_inf 2^e_z + ||L^-H||_inf 2^e_x)``

of ``x``, the first term for the output rounding and the other two for the
forward and the back pass carried to ``x``. The bound is a first-order
estimate (it takes every rounding at its largest and carries it through the
norm of the whole inverse), not a proof. Because the input block exponent
puts the peak of ``z`` at 28 bits, the internal terms stay below one output
LSB up to a Gram condition number of about 1,000, so every active component
must be within 2 output LSBs of ``x`` for a PRB whose reconstructed Gram has a
condition number of 1,000 or less. The unit test checks both limits. ``make
test TESTS=^det`` (seeds 1 and 2) measured a worst error of 0.80 LSB up to
condition number 1,000 and 1.43 LSB above it (condition numbers up to 7,000),
output rounding included.

Output
------

Every RE of a PRB with at least one layer becomes one beat, in subcarrier
order. Layer ``l`` is in ``tdata[32l +: 32]`` (I low) and ``tkeep[4l +: 4]``
is set for the layers of the mask. TUSER carries the slot, symbol and PRB of
the tag, the subcarrier, ``E``, the OR of the floor flags, the incomplete flag
(either RE word, or the factor's Gram incomplete bit), and the backlog flag
(tag kind BACKLOG). TLAST is set on subcarrier 11.

Live beats (kind LIVE) go to the live queue and backlog beats (kind BACKLOG)
to the backlog queue. A beat leaves the rounding stage at most once per
cycle, in PRB bursts of 12.

Live queue and drops
~~~~~~~~~~~~~~~~~~~~

The live queue has 145 entries, ``LIVE_QUEUE_DEPTH`` (144) beats for the
skid budget of the specification plus one for the null beat. A live beat is
written only while fewer than 144 entries are used. The output unit keeps
that test in a register (``live_full_q``), set one cycle ahead from the
queue's count and the write and pop of the cycle, and its checker asserts
that the flag agrees with the count in every cycle. A live beat that finds
144 used is dropped, and so is every further live beat of the same symbol
(slot and symbol number). The symbol is counted once on ``evt_live_drop``. If
the dropped beat was not the first of its PRB, a null beat is written into
the 145th entry: TKEEP zero, TDATA zero, TLAST, the dropped flag and the
TUSER fields of the dropped beat.
The next symbol starts normally.

Backlog queue
~~~~~~~~~~~~~

The backlog queue has 160 entries. The scheduler's credits keep it from
overflowing, and a checker assertion watches that. ``det_bl_credit`` pulses
once for every beat that leaves the backlog queue, and once for every backlog
RE that the engine drops for a missing factor (those REs had credits too).
When both happen in one cycle the second pulse follows in a later cycle.

Missing factor
~~~~~~~~~~~~~~

An RE is dropped at the input when its PRB has no prefetch, when the prefetch
tag disagrees, or when the factor's valid bit is clear. The first such RE of
every symbol (kind, slot and symbol of the tag) pulses ``evt_no_factor``. REs
of a PRB whose factor mask is empty are dropped without an event.

Arbiter
~~~~~~~

The arbiter chooses a queue only when no packet is open, the live queue
first. Once a beat is presented, TVALID and the beat are held until TREADY,
and the arbiter stays with the queue until a TLAST beat has been accepted.

Output latency
~~~~~~~~~~~~~~

The latency from the input to the stream is fixed while the stream is not
held off. The REs of a PRB arrive two cycles apart and wait in the hold RAM
for the last one, and the PRB then leaves in a burst of 12 beats on
consecutive cycles. The table gives the cycle of each step for RE ``j`` of a
PRB (``j`` = 0 to 11), counted from the cycle in which its part 1 arrives
(``cmb_re_part`` 1) and from its readout, which is 25 cycles earlier
(``LAT_DMP + LAT_MF_RE + 1 + LAT_CMB``, see the demapper, matched filter and
combining documents).

.. list-table::
   :header-rows: 1
   :widths: 40 28 16 16

   * - Step
     - Register or signal
     - After part 1
     - After readout
   * - input pairing and block exponent done
     - ``valid_s6`` of ``esm_det_align``
     - 6
     - 31
   * - back stage 1 done
     - output valid of the last stage
     - 254
     - 279
   * - solution register, hold RAM write
     - ``sol_valid``
     - 255
     - 280
   * - peak and ``n`` of the RE
     - ``need_p4``
     - 259
     - 284
   * - hold RAM read
     - ``read_active_q``, ``read_index_q`` = ``j``
     - ``282 - j``
     - ``307 - j``
   * - hold data out, shift found
     - ``hold_rdata``
     - ``283 - j``
     - ``308 - j``
   * - shift and vector registered
     - ``shift_r2``, ``vec_r2``
     - ``284 - j``
     - ``309 - j``
   * - rounded beat, queue write
     - ``beat_data_q``, ``live_push``
     - ``285 - j``
     - ``310 - j``
   * - queue RAM read
     - ``read_issue`` of ``esm_det_queue``
     - ``286 - j``
     - ``311 - j``
   * - register FIFO write
     - ``read_pending_q`` of ``esm_det_queue``
     - ``287 - j``
     - ``312 - j``
   * - beat presented and taken
     - ``m_layer_tvalid``
     - ``288 - j``
     - ``313 - j``

The hold RAM reads of a PRB start in the cycle after the peak of RE 11, 282
cycles after part 1 of RE 0, when the PRB exponent is registered with the
read of RE 0. RE ``j`` therefore waits ``27 - j`` cycles in the hold RAM, and
RE 0 leaves 313 cycles after its readout and RE 11 302 cycles after its own.

The arbiter adds no cycle. It selects the queue from its registered open
flag and the queues' head flags, and the stream fields come from the entry
registers of the register FIFO through that selection, with no register
after it. A beat is presented three cycles after its queue write and leaves
in that cycle if TREADY is high. While the stream is not held off, no
packet of the other queue is open then, because the engine takes at most one RE every two cycles, so the bursts of
two PRBs start at least 24 cycles apart and a burst of 12 beats has left
before the next one is written. None of these steps waits for a factor
read, which is complete before the PRB's first RE arrives (see "Factor
prefetch").

Flush
~~~~~

While ``reg_flush_req`` is high the engine takes no new REs or prefetches and
writes no beats into the queues. The queue writes are gated in ``esm_det``
itself, after the output unit. The stream takes the flush from a register,
one cycle after ``reg_flush_req`` rises, so it can still present a queued beat
in that cycle. A beat already presented stays valid until it is accepted. If a
packet is open after that, the engine sends one null beat (TKEEP zero, TLAST,
flush flag, TUSER fields of the last beat sent). Then ``det_quiet`` is set and
the stream stays idle until ``reg_dp_clear``, which empties both queues and
clears every control register.

No stream output depends on ``reg_flush_req`` or ``reg_dp_clear`` in the same
cycle. The stream is idle while ``reg_dp_clear`` is high only because the
datapath reset sequence raises the clear after ``det_quiet``, and the checker
asserts that order. A clear that arrives while the stream is busy can still
present a beat in its first cycle.

Pipeline and memories
---------------------

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - Step
     - Cycles
     - Content
   * - input
     - 6
     - pair the two RE words and look up the slot, word peaks, ``bitlen``,
       vector exponent, shift into int32 with one extra fraction bit, round
   * - forward stages 0 to 14
     - 8 each
     - coefficient RAM read, three-stage complex multiplier, shift,
       rounded subtract, saturate, the two halves one cycle apart
   * - scaling
     - 8
     - as a substitution stage, with the reciprocal pivots
   * - back stages 15 to 1
     - 8 each
     - as forward
   * - solution register
     - 1
     - ``x``, ``e_x``, tag, mask and flags of the RE, written into the hold
       RAM
   * - peak
     - 4
     - magnitude, maximum over the mask in two steps, ``bitlen``, ``n``
   * - hold
     - ``23 - j``
     - RE ``j`` of the PRB waits in a double-buffered RAM until the peak of
       RE 11 has given the PRB exponent, and the 12 REs are then read one
       per cycle
   * - readout and rounding
     - 3
     - hold RAM read, shift, rounded and saturated beat
   * - output queue
     - 3
     - queue RAM write and read, register FIFO, stream

From part 1 of an RE to the end of back substitution the solver takes 254
cycles. Each of the 31 stages reads its coefficients from its own
coefficient RAM (32 words of 54 bits per multiplier) through the RAM
wrapper. The eight stages with one or two multipliers (forward 11 to 14 and
back 4 to 1) have RAMs of 4,096 bits or less, which the wrapper builds from
flops. The record register (the 12 L
words and the ``D^-1`` word, 6,272 bits) is a plain register, written once per
prefetch and copied to the stage RAMs before the next record arrives. The
hold RAM (2 x 16 entries of the vector, exponent, tag and flags),
the live queue (145 entries) and the backlog queue (160 beats) use the RAM
wrappers. A queue entry holds TDATA, the layer mask, TUSER and TLAST, and
the queue keeps its next beats in a three-entry register FIFO so it can give
one beat per cycle. Added up, the steps bring RE ``j`` of a PRB to
``m_layer`` ``288 - j`` cycles after its part 1 (see "Output latency").

Delay lines
~~~~~~~~~~~

A stage holds a row only while one of its steps reads it: the pivot row as
the multiplier operand, the updated rows until their rounded subtract, and
the rows that it passes on. A row that would wait for four stages or more
without being read goes through a RAM delay line instead:

.. list-table::
   :header-rows: 1
   :widths: 22 14 26 22 16

   * - Content
     - Rows ``j``
     - From
     - To
     - Cycles
   * - forward pass row
     - 0 to 11
     - input of forward stage ``j``
     - input of the scaling stage
     - ``8 (15 - j)``
   * - back pass row
     - 4 to 15
     - input of back stage ``j``
     - solution register
     - ``8 j``
   * - tag, incomplete flag and vector exponent of the RE
     - none
     - input of forward stage 0
     - solution register
     - 248

A delay line (``esm_det_delay``) is a 1R1W RAM written every cycle at a
free-running address and read at the address ``DELAY - 1`` behind it. The
RAM registers its output, so a word comes out exactly ``DELAY`` cycles after
it went in, and the schedule and the latency are the same as with stage
registers. Each row line is one 128 x 64 register-file macro and the tag
line takes two. Beside the vector, the stages carry only the slot index.
Forward rows 12 to 14 and back rows 1 to 3 wait for one to three stages and
stay in the stage registers, because a macro would take more area than the
192 to 704 flops that it replaces. The checker ``esm_det_delay_chk`` asserts
the delay of every line.

Modules
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Content
   * - ``esm_det``
     - queues, arbiter, stream, flush and backlog credits
   * - ``esm_det_solve``
     - stage chain, delay lines, PRB constants of each solution (read from
       the slot registers by the slot of the last stage)
   * - ``esm_det_factor``
     - prefetch requests and queue, record register, per-PRB constants,
       slot registers (given out whole, for every slot)
   * - ``esm_det_align``
     - pairing of the RE words, slot lookup, drop decision, block exponent
   * - ``esm_det_stage``
     - one substitution or scaling stage
   * - ``esm_det_delay``
     - fixed delay line in a 1R1W RAM
   * - ``esm_det_output``
     - PRB exponent, rounding, queue writes and the live queue's full flag
   * - ``esm_det_queue``
     - output queue, a RAM with a three-entry register FIFO
   * - ``esm_det_regfifo``
     - small register FIFO

Timing
------

``make synth UNIT=esm_det`` meets the clock with 22 ps to spare in the
estimate of the layout (1,379,580 cells, 202,994 registers, 244 SRAM
macros, 238,985 um2). The latest path is a product stage of a complex
multiplier in back stage 15 (``a_re_s1`` to ``re_re_high_s2``). Every
stream output starts at a register, and the latest output path has 101 ps
to spare.

Several sub-units are laid out alone, where the port budgets leave a path
from an input port through logic to an output port no time. Three sub-units
avoid such a path as follows:

* ``esm_det_factor`` gives out the slot registers of all 16 slots, and
  each reader selects its slot itself: ``esm_det_align`` by its registered
  slot, and ``esm_det_solve`` by the slot that leaves the last stage.
* ``esm_det_align`` pops the prefetch queue from a register, one cycle
  after the head is taken (see "Factor prefetch").
* ``esm_det_output`` forms its queue writes and their data from registers
  alone, with the live queue's full flag found a cycle ahead, and
  ``esm_det`` holds the writes back during a flush.

None of them is meant to change a port of ``esm_det`` in any cycle, and the
latency is unchanged. The beat and event logs of ``det_random_s1``,
``det_random_s2`` and ``det_colexp0_s3`` and the logs of
``top_holdoff_drop`` and ``top_soft_reset`` (``make test``) are the same,
cycle for cycle, before and after the change. The synthesis figures above
were measured before it.

Each delay line starts its write counter at its own address after reset and
clear (``START``: the row for a forward line, 16 plus the row for a back
line, 32 for the tag line). The read address keeps its distance from the
write address, so the delay is unchanged. With one start value for all,
synthesis merged the equal counters of the 26 delay lines into one register
set that drove the address pins of every delay line macro across the unit,
and the margin was 1 ps, on the sum stage of a multiplier in forward stage
9. Each line now has a counter beside its own macros, which adds 77
registers.

The rounded update ``base - half - dropped bit`` is computed over the last
two cycles of a stage: the lower 18 bits and their borrow before a register,
the upper 18 bits and the saturation after it. The base of each half is
registered ahead of the subtract, the first row's from ``vec_b_q`` and the
second row's from ``vec_c_q``. Written as one 36-bit difference, the update
was built as a ripple chain of full adders, and four runs with small changes
to the stage gave slacks from -155 ps to +6 ps on it.

Each passed row of a stage has its own copy of the second-half select
(``second_s5``), and each multiplier that updates a second row has its own
base select (``first_s4``) and its own enable for that row (``second_s6``),
because one register cannot drive the selects and enables of every row in
time. A multiplier without a second row takes its base from ``vec_b_q``
alone. Synthesis joins equal registers, though, so
some of the copies are merged again.

Registers
---------

The figures below are from ``make synth UNIT=esm_det`` (full build, ASAP7
slow corner, estimate of the layout), before and after the delay lines:

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18

   * - Figure
     - Stage registers
     - Delay lines
     - Change
   * - registers
     - 270,477
     - 202,917
     - -67,560
   * - cells
     - 1,512,733
     - 1,377,217
     - -135,516
   * - area (um2, macros included)
     - 260,473
     - 238,782
     - -21,691
   * - SRAM and register-file macros
     - 218
     - 244
     - +26
   * - slack (ps)
     - +22
     - +1
     - -21

The registers of the engine with the delay lines, counted by name in the
netlist:

.. list-table::
   :header-rows: 1
   :widths: 60 20 20

   * - Block
     - Registers
     - Kind
   * - complex multipliers of the stages (136 ``esm_cmul3``)
     - 70,921
     - pipeline
   * - rows held by the stages (``vec_a_q``, ``vec_b_q``, ``vec_c_q``)
     - 42,752
     - pipeline
   * - shift, quotient, subtract and base registers of each multiplier
     - 33,328
     - pipeline
   * - coefficient RAMs of the eight smallest stages, in flops
     - 17,154
     - storage
   * - stage results (``first_q``, ``second_q``, ``pass_q``)
     - 17,152
     - pipeline
   * - record register, per-PRB constants and prefetch (``esm_det_factor``)
     - 7,129
     - storage
   * - input alignment (``esm_det_align``)
     - 6,088
     - pipeline
   * - queue buffers, pointers and counts
     - 3,486
     - pipeline
   * - output exponent, hold read and rounding (``esm_det_output``)
     - 2,546
     - pipeline
   * - solution register, stage slots and valids, arbiter, counters
     - 2,361
     - control

The coefficient RAMs of the stages with one or two multipliers are 1,728 or
3,456 bits, under the 4,096-bit limit at which the RAM wrapper places a
macro, so they stay in flops. The record register is read in parallel by
every stage RAM write.

Unit test
---------

``dv/unit/det/gen_det.py`` builds random regularized Gram matrices (some with
two correlated users, condition numbers up to several thousand), factors them
with SciPy, quantizes the factor into the record format and drives a script of
prefetches and RE words (int28 components whose word peak fills 22 to 27
magnitude bits), with random sink backpressure. ``tb_esm_det`` plays
the script, serves the factor reads as the LDL^H read port does and logs every
accepted beat and event. ``check_det.py`` then checks, against
``scipy.linalg.solve_triangular`` in float64, every active component within
the bound above and, for condition numbers up to 1,000, within 2 LSBs, the exponent within one of the float64 PRB peak, and exactly
the TKEEP, TUSER fields, TLAST, packet order per symbol, empty and invalid
PRBs (no beats, one ``evt_no_factor``), the live queue overflow (one
``evt_live_drop``, the symbol cut to a prefix with a dropped null beat), the
backlog credits (one per backlog beat) and the flush (flush null beat on an
open packet, ``det_quiet``). The checker ``dv/checkers/esm_det_chk.sv`` holds
the AXI4-Stream rules, the queue limits, the arbiter rule, the prefetch
spacing that the slot reuse needs, the pairing of part 0 and part 1, and the
reset order that the registered flush and clear rely on (``det_quiet`` high
when ``reg_dp_clear`` rises, no beat during the clear).

The budget case (``gen_det.py --case budget``) keeps TREADY high except for
hold-offs that start in the cycle in which a chosen beat is presented, listed
in ``det_holdoffs.txt``. Hold-offs of 256 cycles from the first beat of a
PRB, from a mid-PRB beat, between two bursts and inside a backlog packet
that opened just before a live burst must lose no beat, and one of 400
cycles must drop and count its symbol. A trigger that never fires fails the
test.
