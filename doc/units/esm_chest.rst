Channel estimator (esm_chest)
=============================

Each slice has one channel estimator. It takes the pilot REs of its four
antennas from the demapper, removes the pilot values and the cover codes,
smooths the per-PRB raw estimates across PRBs, estimates the noise from the
smoothing residual and writes one 16-bit H matrix per PRB (16 layers by 4
antennas, one exponent) into its H RAM. The same eight words go to the matched
filter for the Gram, exactly ``LAT_CHE_H`` (144) cycles after the PRB's first
pilot RE of the last pilot symbol left the demapper. The matched filter reads
the H RAM back for the data symbols.

Every step runs on a fixed schedule relative to the first RE of each PRB, so
the estimator of every slice produces its words in the same cycles whatever
its data. The estimator keeps up with one PRB every 24 cycles (one RE every
two cycles), which is the fastest pilot readout.

Structure
---------

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Module
     - Contents
   * - ``esm_chest``
     - RE intake, occasion state and descriptor fields, PRB records and
       start pipeline
   * - ``esm_chest_pilot``
     - conjugate multiply, pilot hold RAM, exponent alignment, time
       despreading and the pilot buffers
   * - ``esm_chest_despread``
     - frequency despreading, pair values and raw estimates
   * - ``esm_chest_smooth``
     - allocation windows, layer sequencer, raw store and tap select
   * - ``esm_chest_fir``
     - smoothing FIR, PRB peak and exponent
   * - ``esm_chest_noise``
     - pair store, noise residual and noise partial
   * - ``esm_chest_out``
     - smoothed values store and output words
   * - ``esm_chest_hram``
     - H RAM, matched-filter read port and readback command queue

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 26 8 20 46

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
     - synchronous clear of all control state
   * - ``reg_desc0``, ``reg_desc1``
     - in
     - ``DESC_W``
     - descriptor banks. A PRB uses the bank of its tag's ``dbank`` bit,
       which must hold its fields from the first pilot RE of the occasion
       until the last H word of its last PRB.
   * - ``reg_slice_mask0``, ``reg_slice_mask1``
     - in
     - ``ANT_PER_SLICE``
     - antenna mask bits of the slice's antennas in bank 0 and 1, read with
       the bank of the occasion
   * - ``dmp_pilot_valid``
     - in
     - 1
     - pilot RE (kinds PILOT_FIRST, PILOT_LAST, CAL)
   * - ``dmp_pilot_y``
     - in
     - ``4*CPLX_W``
     - antenna ``a`` at ``[32a +: 32]``, I low
   * - ``dmp_pilot_exp``
     - in
     - ``4*FFT_EXP_W``
     - exponent of antenna ``a`` at ``[4a +: 4]``
   * - ``dmp_pilot_ok``, ``dmp_pilot_tag``, ``dmp_pilot_ctl``
     - in
     - 1, ``TAG_W``, ``RECTL_W``
     - ok flag, tag and RE control of the RE
   * - ``che_h_valid``, ``che_h_idx``
     - out
     - 1, 3
     - eight consecutive words 0 to 7 per PRB of a PILOT_LAST symbol
   * - ``che_h_word``
     - out
     - ``8*CPLX_W``
     - word ``w``: antenna ``w/2``, layers ``8(w%2)`` to ``8(w%2)+7``,
       coefficient ``j`` at ``[32j +: 32]``, I low
   * - ``che_h_exp``, ``che_h_tag``
     - out
     - ``EXP_W``, ``TAG_W``
     - PRB exponent, tag of the PRB's first RE, held for the eight words
   * - ``che_h_noise_mant``, ``che_h_noise_exp``, ``che_h_noise_cnt``
     - out
     - ``MANT_W``, ``EXP_W``, ``NOISE_CNT_W``
     - noise partial and antenna count, held for the eight words
   * - ``mf_h_rd_en``, ``mf_h_rd_bank``, ``mf_h_rd_prb``
     - in
     - 1, 1, ``PRB_W``
     - H RAM read request (pulse)
   * - ``che_hrd_valid``, ``che_hrd_idx``, ``che_hrd_word``, ``che_hrd_exp``
     - out
     - 1, 3, ``8*CPLX_W``, ``EXP_W``
     - the eight words of the requested PRB, word 0 ``HRAM_RD_LAT`` (2)
       cycles after the request, on consecutive cycles
   * - ``rbs_hrd_valid``, ``rbs_hrd_bank``, ``rbs_hrd_prb``, ``rbs_hrd_word``
     - in
     - 1, 1, ``PRB_W``, 3
     - readback command for one H RAM word (pulse)
   * - ``che_rbrd_grant``
     - out
     - 1
     - the oldest waiting command is read in this cycle
   * - ``che_rbrd_valid``, ``che_rbrd_word``, ``che_rbrd_exp``
     - out
     - 1, ``8*CPLX_W``, ``EXP_W``
     - the readback word and its PRB exponent, ``HRAM_RD_LAT`` (2) cycles
       after the grant

Pipeline
--------

Cycle ``t_P`` below is the cycle in which the first RE (subcarrier 0) of PRB
``P`` of a PILOT_LAST symbol is on ``dmp_pilot_*``. The REs of a PRB arrive
in subcarrier order at most one every two cycles, so successive PRBs are at
least 24 cycles apart.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Cycle
     - Step
   * - ``t_P + 2s``
     - RE of subcarrier ``s``: input register, conjugate multiply, pilot
       hold RAM read (two-symbol occasions), rounding, exponent alignment
       and time despreading. The T values are written into the PRB's pilot
       buffer (two buffers, alternating by PRB) in cycle ``t_P + 2s + 5``.
   * - ``t_P + 27 + l``
     - layer ``l`` (0 to 15): pilot selection, then the pilot values, signs,
       pair values and raw sum on the following cycles. The pair values go to
       the pair store in cycle ``t_P + 31 + l`` and the raw estimate to the
       raw store (8 PRB slots, slot ``P mod 8``) in cycle ``t_P + 33 + l``.
   * - ``t_P + 105``
     - the PRB's allocation window is looked up and its ok flag taken
   * - ``t_P + 107 + l``
     - layer ``l``: raw store read, smoothing FIR over the raw estimates of
       PRBs ``P-3`` to ``P+3``, the smoothed value, the PRB peak and the
       residual energy
   * - ``t_P + 144 + w``
     - word ``w`` (0 to 7) on ``che_h_*`` and written to the H RAM

For a PILOT_FIRST symbol only the first row runs, and the products go to the
pilot hold RAM at entry ``k``. CAL REs are ignored here, and the calibration
accumulator (``esm_calacc``) takes them from the same demapper outputs.

The raw estimates of PRB ``P + 3`` are in the raw store one cycle before the
smoothing of PRB ``P`` reads them, when the pilot REs arrive every two cycles.
The estimator therefore needs the pilot REs of a PILOT_LAST symbol at the
full rate of one every two cycles. Slower REs would let the smoothing read
the previous contents of a raw store slot.

Memories
--------

.. list-table::
   :header-rows: 1
   :widths: 20 30 14 36

   * - Memory
     - Size
     - Macros
     - Use
   * - Pilot hold RAM
     - 3,276 x 144 bits, ``esm_ram_sp``
     - 65 SRAM (256 x 32)
     - products ``z`` of the first pilot symbol, four antennas, entry ``k``
   * - Pair store
     - 128 x 504 bits, ``esm_ram_1r1w``
     - 8 register file (128 x 64)
     - pair values of 8 PRBs x 16 layers, for the noise residual
   * - Raw store
     - 8 x (32 x 176 bits), ``esm_ram_1r1w``
     - 32 register file (32 x 46)
     - raw estimates of 8 PRBs, one RAM per PRB slot, words 0 to 15
   * - Smoothed values store
     - 2 x (32 x 224 bits), ``esm_ram_1r1w``
     - 10 register file (32 x 46)
     - the smoothed values of a PRB until its words are sent, words 0 to 15
   * - Pilot buffers
     - 2 x (12 x 304 bits), registers
     - none
     - T0 and T1 of the 12 subcarriers of a PRB, by PRB parity
   * - H RAM
     - 4,368 x 264 bits, ``esm_ram_sp``
     - 144 SRAM (256 x 34)
     - entry ``2184 b + 8 P + w`` holds word ``w`` of PRB ``P`` in bank
       ``b`` (256 bits) and the PRB exponent (8 bits)

The raw store and the smoothed values store use only the lower 16 words of
each RAM. They are declared 32 words deep, the depth of the register-file
macro, because the RAM wrapper keeps an array of 4,096 bits or less in flops
and each of these RAMs holds 2,816 or 3,584 bits.

Word ``8 p + 2 a + g`` of smoothed values bank ``k`` holds antenna ``a`` of
layers ``8 g + 4 k`` to ``8 g + 4 k + 3`` of a PRB of parity ``p``, so the
two banks give the eight layers of an H word in one read. The smoothed values
of layers ``4 q`` to ``4 q + 3`` are collected in a group register (``q``
mod 2) and written to bank ``q`` mod 2, one antenna per cycle, in the four
cycles after layer ``4 q + 3``. The last word of a PRB is written 8 cycles
before its word 0 is read, and a PRB of the other parity writes during the
reads. A following PRB of the same parity must start its smoothing at least
26 cycles after the PRB before it, which the PRB spacing of 24 cycles gives
only when PRBs alternate in parity, as the pilot buffers also require.

The pilot buffers stay in registers. The despreader reads six of the twelve
subcarriers in every cycle, so a RAM form needs six banks of four 304-bit
words, which would take 42 register-file macros for 7,296 bits.

The H RAM has one port. The estimator writes it only in the eight output
cycles of a PILOT_LAST PRB and the matched filter reads it only for data
symbols, which the scheduler keeps apart. If both meet in one cycle the write
is done, the read returns the written word, and the bound checker fails.

The slice readback reads single words through the readback port. The
estimator keeps up to two commands, with their RAM addresses, in a queue and
reads the oldest in a cycle in which it does not write and the matched filter
does not read the H RAM, so a readback never delays either of them. The
sender must never have more than two commands waiting, counting a command as
taken at its grant. The grant depends on the estimator's registers only, so no
path runs from the command inputs to an output within a cycle. A readback
read changes the RAM's read data in a cycle in which ``che_hrd_valid`` is
low, so ``che_hrd_word`` differs from earlier builds only in cycles without
``che_hrd_valid``.

Area
----

The figures below come from ``make synth UNIT=esm_chest SYN_THREADS=2`` on
the full build (one slice's estimator, slow corner). The slack is that of the
synthesis estimate of the layout.

.. list-table::
   :header-rows: 1
   :widths: 34 12 12 14 12 10

   * - RTL
     - Registers
     - Cells
     - Area (um2)
     - SRAM macros
     - Slack (ps)
   * - Raw store and smoothed values in flops
     - 56,026
     - 242,152
     - 114,257
     - 217
     - 15
   * - Raw store in register-file macros
     - 32,093
     - 161,712
     - 104,595
     - 249
     - 16
   * - Smoothed values store in register-file macros
     - 26,499
     - 138,748
     - 102,284
     - 259
     - 74
   * - Raw store read address from its own register
     - 26,503
     - 137,900
     - 102,232
     - 259
     - 5

Of the registers that remain, the pilot buffers hold 7,296 and the smoothing
FIR pipeline about 4,900. The rest are pipeline and control registers.
The raw store macros take their read address from a copy of the layer
counter (``raw_layer_q``). Driven by the counter itself, their address load
put -789 ps on the path to the coefficient select (``coef_s1``) in the timing
report under ideal clocks (``paths.txt``). The same RTL gives different slack
from run to run (see the synthesis document), and the latest path of the last
run is the FIR adder tree, as before the change.

Numerics
--------

The notation follows the numerics document. ``C`` is the comb (4 with
``comb4`` set, else 2), ``n_p`` the number of pairs per PRB (2 for comb 4,
3 for comb 2), and ``(o_l, f_l, t_l)`` the comb offset, frequency code and
time code of layer ``l`` in the descriptor bank of the PRB. Antenna ``a`` of
slice ``s`` is array antenna ``4 s + a``, and it is counted when its
antenna mask bit ``DESC_ANT_MASK_LSB + 4 s + a`` is clear (a set bit masks
the antenna). ``esm_top`` selects the four mask bits of each bank for the
slice (``reg_slice_mask0``, ``reg_slice_mask1``).

Products
~~~~~~~~

For each pilot RE with sample ``y_a`` (int16 I and Q) and pilot value ``p``
(int16, 15 fraction bits), the product per antenna is

``z_a = sat(round_shift(y_a * conj(p), 15), 18)``

per component, with the complex product formed exactly. The products of a
PILOT_FIRST RE are stored in the pilot hold RAM at entry ``k``
(``ctl.re``). The exponents ``e0_a`` of a PILOT_FIRST symbol and ``e1_a`` of
a PILOT_LAST symbol are taken from the symbol's RE with ``k = 0``.

Time despreading
~~~~~~~~~~~~~~~~

A PILOT_LAST symbol belongs to a two-symbol occasion when the PILOT_FIRST
symbol just before it (same slot, symbol number one lower) was received.
With ``z0`` the held product and ``z1`` the product of the PILOT_LAST RE:

* two symbols: ``m_a = max(e0_a, e1_a)``, ``u0 = floor_shift(z0, m_a - e0_a)``,
  ``u1 = floor_shift(z1, m_a - e1_a)``, ``T0 = u0 + u1``, ``T1 = u0 - u1``,
  and the antenna exponent is ``x_a = m_a - 1``;
* one symbol: ``T0 = z1``, ``T1 = 0`` and ``x_a = e1_a``.

T values are 19-bit. Layer ``l`` uses ``T1`` when the occasion has two
symbols, ``tcode_en`` is set and ``t_l = 1``, and ``T0`` otherwise.

Frequency despreading
~~~~~~~~~~~~~~~~~~~~~

For PRB ``P`` and layer ``l``, pilot ``n`` (0 to ``12/C - 1``) is the RE of
subcarrier ``o_l + C n`` of the PRB and ``T(n)`` its selected T value. Its
sign is ``s_n = (-1)^(f_l (g + n))``, where ``g`` is ``P mod 2`` for comb 4
and 0 for comb 2 (the parity of the global pilot index of pilot 0). The pair
values are

* comb 4: ``Q_0 = s_0 T(0) + s_1 T(1)``, ``Q_1 = s_1 T(1) + s_2 T(2)``;
* comb 2: ``Q_j = s_2j T(2j) + s_2j+1 T(2j+1)`` for ``j = 0, 1, 2``.

The pair estimate is ``Q_j 2^(x_a - 1)``. The raw estimate is ``r 2^(x_a - 2)``
with ``R = sum_j Q_j`` and

* comb 4: ``r = R``;
* comb 2: ``r = round_shift(R * 43691, 16)`` (two thirds).

``Q`` is 21-bit and ``r`` 22-bit. Both are computed for every layer, in or
out of the mask.

Smoothing
~~~~~~~~~

A PRB ``Q`` is in the allocation of layer ``l`` seen from ``P`` when it was
received in the same symbol, its mask bit ``l`` is set, and no boundary bit
``l`` is set on the PRBs strictly after the smaller and up to the larger of
``P`` and ``Q``. ``dl`` is the number of PRBs ``P-1``, ``P-2``, ``P-3`` in the
allocation, counted from ``P`` outward and stopping at the first one that is
not, and ``dr`` likewise for ``P+1`` to ``P+3``. With the coefficient set
``e = 4 dl + dr`` and ``c_e,t`` its tap ``t`` (int16, 14 fraction bits,
tap ``t`` weighs PRB ``P - 3 + t``):

``hs = round_shift(sum over t with P-3+t in the allocation of c_e,t * r(P-3+t), 14)``

per component, at exponent ``x_a - 2``. ``hs`` is 28-bit and is not
saturated. A layer whose mask bit is clear in PRB ``P`` gets ``hs = 0``.

PRB exponent
~~~~~~~~~~~~

With ``X = max_a x_a`` over the four antennas, the aligned values are
``v = floor_shift(hs_l,a, X - x_a)`` and ``peak`` is the largest ``mag(v)``
over the 64 coefficients. If ``peak = 0`` the PRB exponent is ``EXP_EMPTY``
(-128) and every coefficient is 0. Otherwise

``E = X - 2 + bitlen(peak) - 15``

and every coefficient is ``h = sat(round_shift(hs, E - x_a + 2), 16)`` per
component, where a negative shift is an exact left shift.

Noise
~~~~~

For each antenna, layer ``l`` in the PRB's mask and pair ``j``, the residual
is ``d = sat(round_shift(2 Q_j - hs, 4), 18)`` per component, at exponent
``x_a + 2``. The residual energy is ``S_a = sum over l and j of (d_re^2 +
d_im^2)`` (42-bit).

The counted antennas are those with a clear mask bit. With ``y_a = 2 x_a + 4``
and ``Y`` the largest ``y_a`` of the counted antennas,
``S = sum over counted a of floor_shift(S_a, Y - y_a)``. If no antenna is
counted, the mask is empty or ``S = 0``, the noise mantissa is 0 and its
exponent ``EXP_EMPTY``. Otherwise, with ``b = bitlen(S)``,
``sh = max(0, b - 24)``, ``n_l`` the number of layers in the mask and
``K = round(2^16 / (n_l n_p))``:

* ``che_h_noise_mant = floor_shift(floor_shift(S, sh) * K, 16)``
* ``che_h_noise_exp = Y + sh + q``, with ``q`` = 2 for a two-symbol occasion
  and 1 for one symbol.

``K`` comes from a 32-entry constant table. The result is the sum over the
counted antennas of the residual energy per pair and layer, scaled by the
variance ratio of a pair estimate to one RE (1/2 for one symbol, 1/4 for two),
so it estimates the per-RE noise variance in store units squared for a pilot
of magnitude one. The smoothed value contains the PRB's own pilots, so the
estimate is low by roughly the weight of the centre tap, and the comb 4 pairs
overlap. ``che_h_noise_cnt`` is the number of counted antennas.

Missed pilot symbols
~~~~~~~~~~~~~~~~~~~~

The occasion is ok for PRB ``P`` when every RE of the PILOT_FIRST symbol
(two-symbol occasions) and every RE of the PILOT_LAST symbol received before
cycle ``t_P + 105`` (which includes all of PRB ``P + 3``) had ``ok`` set. The demapper's ok is constant over a symbol, so this is the ok of
the whole occasion. When it is clear, PRB ``P`` gets zero H with exponent
``EXP_EMPTY``, noise mantissa 0, noise exponent ``EXP_EMPTY`` and count 0, in
the same cycles, in the H RAM too.

Testing
-------

``dv/unit/chest`` drives pilot REs generated by ``gen_chest.py`` from a known
channel per layer and antenna (slowly varying across subcarriers) plus noise
at 25 dB, on comb 2 and comb 4, one- and two-symbol occasions with and
without time codes, both frequency codes, layer masks and boundaries that
change from PRB to PRB (with an empty PRB), masked antennas and a missed first
and a missed last pilot symbol. The testbench checks exactly the cycle of
every word (``LAT_CHE_H``), the word order and the tag, and reads every PRB
back through the H RAM port. ``check_chest.py`` compares the H words and the
noise with a float64 implementation of the same estimator without rounding,
and checks exactly the zero H outside the masks, the ok rule, the empty
exponents and the noise count. A coefficient must be within
``0.5 sqrt(2) 2^E + 3 (W + 1) 2^X`` of the float value, where ``W`` is the sum
of the absolute tap weights used and ``X`` the largest antenna exponent: the
final rounding, plus the product, alignment and two-thirds roundings carried
through the smoothing. The noise must be within 5 % plus ``8 n_p c 2^(2X+4)``
for ``c`` counted antennas, the quantization of the residuals.

The stimulus also cuts one two-symbol occasion with a datapath reset of 16
cycles in the middle of a PRB of its last pilot symbol. The testbench drops
the PRBs of that occasion, checks that the estimator's control state is back
at its reset values after the reset, and checks every later occasion as
usual. Throughout the run, including the matched filter's H RAM reads at the
end, the testbench sends readback commands for written words at random,
keeping at most two waiting. It checks that each is read only in a cycle
without an H RAM write or a matched-filter read, that each returns the written
word ``HRAM_RD_LAT`` cycles after its grant, and that both kinds of conflict
occurred. The
matched filter's words keep their exact cycles.
