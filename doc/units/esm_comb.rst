Combining network (esm_comb)
============================

The combining network adds the link words of the sixteen slices into one
word per cycle. Every slice sends eight complex int24 lanes with one int8
exponent per cycle, and the scheduler sends the tag and part that it expects
on the link in the same cycle. The network checks every slice against that
expectation, adds the words that agree in a four-level binary tree with
exponent alignment at every node, and delivers int28 lanes at the largest
slice exponent exactly ``LAT_CMB``
(10) cycles after the link cycle, as an RE word (kinds LIVE and BACKLOG) or a
Gram word (kind GRAM). The expected tag, part and mask travel beside the
data, so the output tag is always the scheduler's tag, never a slice's.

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
     - synchronous clear of the pipeline valid bits and event state
   * - ``mf_link_all``
     - in
     - ``NUM_SLICES*LINK_W``
     - link word of slice ``s`` at ``[s*LINK_W +: LINK_W]`` (``esm_link.vh``)
   * - ``sch_cmb_valid``
     - in
     - 1
     - a link word is expected in this cycle
   * - ``sch_cmb_tag``
     - in
     - ``TAG_W``
     - expected tag
   * - ``sch_cmb_part``
     - in
     - ``LINK_PART_W``
     - expected part (0 or 1 for RE words, 0 to 16 for Gram words)
   * - ``sch_cmb_mask``
     - in
     - ``NUM_LAYERS``
     - layer mask of the PRB, passed to ``cmb_gram_mask``
   * - ``cmb_re_valid``, ``cmb_re_part``, ``cmb_re_tag``
     - out
     - 1, 5, 32
     - RE word, expected kind LIVE or BACKLOG
   * - ``cmb_re_lanes``, ``cmb_re_exp``
     - out
     - 448, 8
     - summed int28 lanes (lane ``j`` I at ``[56j +: 28]``, Q at
       ``[56j+28 +: 28]``, ``CMB_LANES_W``) and exponent
   * - ``cmb_re_incomplete``
     - out
     - 1
     - a slice disagreed or had its ok flag clear
   * - ``cmb_gram_valid``, ``cmb_gram_part``, ``cmb_gram_tag``
     - out
     - 1, 5, 32
     - Gram word, expected kind GRAM
   * - ``cmb_gram_lanes``, ``cmb_gram_exp``
     - out
     - 448, 8
     - summed Gram entries, same layout as ``cmb_re_lanes``, and exponent
   * - ``cmb_gram_incomplete``
     - out
     - 1
     - a slice disagreed (ok flags are not used)
   * - ``cmb_gram_mask``
     - out
     - 16
     - ``sch_cmb_mask`` of the same cycle
   * - ``cmb_noise_mant``, ``cmb_noise_exp``, ``cmb_noise_cnt``
     - out
     - 24, 8, 7
     - noise sum and antenna count, valid with Gram part 0
   * - ``evt_tag_err``
     - out
     - 1
     - pulse, at least one slice disagreed in that link cycle
   * - ``evt_incomplete``
     - out
     - 1
     - pulse, first RE word of a symbol with a cleared ok flag

All word outputs and ``evt_tag_err`` belong to the link cycle ``t`` and
appear in cycle ``t + 10``. A word whose expected kind is neither GRAM nor
LIVE/BACKLOG (a scheduler fault) is checked and counted but leaves on no
output.

Slice check
-----------

In a cycle with ``sch_cmb_valid`` high, slice ``s`` contributes when its link
valid bit is set, its link tag equals ``sch_cmb_tag`` and its link part equals
``sch_cmb_part``. Every other slice disagrees. A disagreeing slice is replaced
by an empty contribution: lanes zero, exponent -128, noise mantissa zero, noise
exponent -128, count zero. If at least one slice disagrees, the word is
incomplete and ``evt_tag_err`` pulses once for that cycle.

In a cycle with ``sch_cmb_valid`` low no word is expected. A slice whose link
valid bit is set in such a cycle also disagrees with the timeline and pulses
``evt_tag_err``, but no word is produced.

For an RE word, a contributing slice whose ok flag is clear makes the word
incomplete too. Its data (zero, from the slice) is added normally.
``evt_incomplete`` pulses with the first such word of each symbol: the
network keeps the symbol (slot and symbol fields of the tag) of the last
counted word, one for kind LIVE and one for kind BACKLOG, and pulses only when
the symbol differs. ``reg_dp_clear`` forgets both. A symbol whose words are
interleaved with those of another incomplete symbol of the same kind is
counted again.

Numerics
--------

The tree has 16 leaves and four levels of two-input nodes. Node ``k`` of
level 1 adds slices ``2k`` and ``2k+1``, and node ``k`` of every further level
adds nodes ``2k`` and ``2k+1`` of the level before. A word is 16 signed
components (I and Q of the eight lanes, component ``2j`` is the I of lane
``j``) with one exponent for all of them. The leaves are the int24 link
words, and a node of level ``L`` turns two words with int(23+L) components
into one word with int(24+L) components, so the root gives int28 components.

For a lane node with inputs ``(ma, ea)`` and ``(mb, eb)``:

* ``e = max(ea, eb)``, the output exponent,
* ``m = round_shift(ma, e - ea) + round_shift(mb, e - eb)`` per component.

The input with the larger exponent is not shifted, and with equal exponents
neither input is. ``round_shift`` is taken exactly for every shift, so a shift
of the input width or more gives 0. The sum always fits the output width, so
no saturation is needed. The output exponent of a word is therefore the
largest exponent among the contributing slices, or -128 when no slice
contributes. Disagreeing slices enter as zero lanes with exponent -128, which
never shift a contributing word. A contributing slice that sends exponent -128
is added like any other word.

The noise keeps its uint24 format with one bit of exponent growth per node,
because the port to the LDL^H engine is uint24 and its truncation does not
limit the accuracy (see below). For a noise node with inputs ``(na, ea)`` and
``(nb, eb)``:

* ``e = max(ea, eb) + 1``,
* ``n = floor_shift(na, e - ea) + floor_shift(nb, e - eb)``, where the shift
  is at least 1 and a shift of 24 or more gives 0,
* the output exponent is -128 when ``ea = eb = -128``, else ``min(e, 127)``.

An input exponent of 127 is outside the operating range: the node then limits
the exponent to 127 while the mantissas are halved. The noise count is the
plain sum of the contributing slices' uint3 counts, at most 64 in seven bits.

You can check the lanes against a float64 reference. Let ``S`` be the float64
sum of ``m * 2^e`` over the contributing slices and ``E`` the output exponent.
Each ``round_shift`` differs from the exact quotient by less than half an LSB
of its node's exponent, and only the input with the smaller exponent is
rounded. A subtree of ``L`` levels whose root has exponent ``E`` therefore
errs by at most ``f(L) * 2^E``, with ``f(0) = 0`` and
``f(L) = max(2 f(L-1), 1/2 + 3/2 f(L-1))`` (equal exponents, or one input at
``E`` and the other at ``E - 1`` or lower). This gives 1/2, 5/4, 5/2 and 5,
so every component of ``m * 2^E`` lies within ``5 * 2^E`` of ``S``. The bound
is reached only when exponent steps of one and half-LSB remainders line up in
all four quarters of the tree.

The noise loses less than one LSB of the node exponent per ``floor_shift``.
With the output exponent ``En``, the four levels lose less than ``2 * 2^En``
each, so ``n * 2^En`` lies in ``(Sn - 8 * 2^En, Sn]``, where ``Sn`` is the
float64 sum of the contributing partials. When the partials are normalized to
about 22 bits, as the estimator gives them, the largest partial keeps at least
18 bits at ``En``, so the bias is below ``2^-15`` of the noise. The noise only
loads the Gram diagonal, and its own estimate scatters by several percent, so
this bias is far below the 40 dB accuracy target.

Pipeline
--------

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Stage
     - Work
   * - s1
     - register the link words and the expected tag, part, mask and valid
   * - s2
     - compare every slice, register the masked leaf mantissas, the flags and
       the level-1 shift counts and exponents
   * - s3, s4
     - level 1: shift, then add, while level 2 registers its shift counts and
       exponents
   * - s5, s6
     - level 2
   * - s7, s8
     - level 3
   * - s9, s10
     - level 4, output registers

Every node works on exponents one cycle ahead of the mantissas. It registers
its shift counts and its exponent in the cycle before its mantissas arrive,
so the shift of the first node stage starts from registers. In that stage only
the input with the smaller exponent is shifted, and its last bit shifted out
enters the add of the second stage as the carry. The root exponents pass one
more register to meet the sums at s10.

The expected valid, tag, part, kind, mask and flags move one register per
stage, so every expected word leaves exactly 10 cycles after its link cycle,
in the order it came, whatever the data.

Parameters
----------

``SLICE_COUNT`` (default ``NUM_SLICES``) sets the number of link words on
``mf_link_all``. Leaves above ``SLICE_COUNT`` are empty, so the tree, its
latency and its results are unchanged. Only the formal proof uses a smaller
value.

Formal proof
------------

``dv/formal/comb/comb.sby`` proves with SymbiYosys, at ``SLICE_COUNT = 4``,
that every cycle with ``sch_cmb_valid`` high produces exactly one word (RE or
Gram by its kind) 10 cycles later with the same tag, part and mask, that no
word appears without an expected word 10 cycles earlier or within 10 cycles
of a reset or clear, that ``evt_tag_err`` pulses exactly when a slice
disagreed 10 cycles earlier, and that the exponent of every word is the
largest exponent of its contributing slices (-128 when none contributes). The
proof is by k-induction with a depth of 24
cycles, so it holds for traces of any length. Because output ``t + 10`` is
tied to input ``t`` for every ``t``, no tag is lost, duplicated or reordered.
The same properties are concurrent assertions in
``dv/checkers/esm_comb_chk.sv`` and run in every simulation. The checker also
asserts that a word without a contributing slice has all lanes zero.

Unit test
---------

``dv/unit/comb/gen_comb.py`` writes random link cycles: RE symbols with a
cleared ok flag in one slice, Gram PRBs of 17 parts with noise partials,
idle cycles with stray slice words, exponent spreads up to 60, staircases of
exponents one apart with odd mantissas (the rounding worst case), full-scale
words with equal exponents (the int28 range), empty slice words, tag
mismatches on slice 0, wrong parts, dropped valid bits and one 16-cycle
``reg_dp_clear``. For every output cycle it gives the float64 sum of the
contributing slices, the exponent (the largest contributing exponent) and the
exact flags and events. It also gives the integer lanes and noise of the node
rules above, written in Python from this document. ``tb_esm_comb`` checks every
output cycle: valid bits, tag, part, mask, incomplete flag, both events and the
exponents exactly, every lane within ``5 * 2^E`` of the float64 sum and the
noise within the bound above, and every lane and the noise bit for bit against
the integer rules.
