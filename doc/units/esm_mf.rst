Matched filter (esm_mf)
=======================

Each slice has one matched filter with 32 complex multipliers of 16 by 16
bits (``esm_cmul2``, two stages). For every data RE it forms the slice's
share of ``H^H y`` in two cycles, layers 0 to 7 in part 0 and layers 8 to 15
in part 1, using the H of the RE's PRB held in registers. For every PRB of a
last pilot symbol it forms the upper triangle of ``H^H H`` in 17 cycles from
the words the estimator sends on ``che_h_*``. Both results leave on
``mf_link`` with a fixed latency. The scheduler keeps the two apart, so the
multipliers are never claimed twice in one cycle.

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
   * - ``dmp_data_valid``, ``dmp_data_y``, ``dmp_data_exp``,
       ``dmp_data_ok``, ``dmp_data_tag``, ``dmp_data_ctl``
     - in
     - 1, ``4*CPLX_W``, ``4*FFT_EXP_W``, 1, ``TAG_W``, ``RECTL_W``
     - data RE from the demapper (kinds LIVE and BACKLOG). The control word
       is not used.
   * - ``che_h_*``
     - in
     - see the estimator
     - eight H words of a PRB for the Gram, with exponent, tag and noise
   * - ``sch_pf_valid``, ``sch_pf_tag``
     - in
     - 1, ``TAG_W``
     - prefetch of a data PRB, ``LAT_PREFETCH`` (24) cycles before its first
       RE is issued
   * - ``mf_h_rd_en``, ``mf_h_rd_bank``, ``mf_h_rd_prb``
     - out
     - 1, 1, ``PRB_W``
     - H RAM read request
   * - ``che_hrd_valid``, ``che_hrd_idx``, ``che_hrd_word``, ``che_hrd_exp``
     - in
     - 1, 3, ``8*CPLX_W``, ``EXP_W``
     - H RAM words
   * - ``mf_link``
     - out
     - ``LINK_W``
     - link word (``esm_link.vh``)

H registers
-----------

A prefetch in cycle ``f`` names the PRB (tag PRB field) and the H bank (tag
``hbank`` bit). The matched filter sends the read request in cycle ``f + 8``
and writes the eight words into one of two H buffers, alternating with every
prefetch. The delay keeps the buffer of the PRB before the previous one in
use until its last RE has passed the multipliers. Each buffer records its PRB,
bank and a valid bit, which is cleared by the request and set by word 7. A
data RE uses the valid buffer whose PRB and bank match its tag. If neither
matches, the H is missing and the RE gives zero lanes with exponent
``EXP_EMPTY``.

For the Gram, the eight ``che_h`` words are collected into a third buffer and
copied to a fourth when word 7 arrives, so the next PRB's words can arrive
while the Gram runs.

The four buffers (7,936 bits) are the only storage of the unit, and they stay
in registers. An RE reads 1,024 bits of its buffer in every cycle and a Gram
part reads 64 entries of 32 bits at addresses that differ from lane to lane,
so a RAM would need a word as wide as the read. The two RE buffers as four
register files of 4 x 256 bits would take 24 ``fakeregfile_32x46`` macros
(2,451 um2), about twice the 1,194 um2 of their 4,096 flip-flops, and the
Gram buffers would need 64 read ports. The other registers of the unit belong to
the pipelines of the 32 complex multipliers. ``make synth UNIT=esm_mf`` gives
a slack of 1 ps, 128,425 cells, 21,051 registers, no SRAM macro and
19,097 um2.

Link timing
-----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Word
     - Cycle on ``mf_link``
   * - RE part ``p`` (0, 1)
     - ``t + LAT_MF_RE + p`` (``t + 8 + p``), ``t`` = cycle of
       ``dmp_data_valid``
   * - Gram part ``p`` (0 to 16)
     - ``g + LAT_MF_GRAM + p`` (``g + 16 + p``), ``g`` = cycle of ``che_h``
       word 0

In every other cycle the link valid bit is 0 and the other fields are 0.

.. list-table::
   :header-rows: 1
   :widths: 22 39 39

   * - Field
     - RE word
     - Gram word
   * - valid
     - 1
     - 1
   * - ok
     - ``dmp_data_ok``
     - 1
   * - tag
     - ``dmp_data_tag``
     - ``che_h_tag`` with kind GRAM and subcarrier 0
   * - part
     - ``p``
     - ``p``
   * - noise
     - mantissa 0, exponent ``EXP_EMPTY``, count 0
     - part 0: ``che_h_noise_*``. Other parts as for RE words.

An RE part or a Gram part is issued to the multipliers in one cycle: RE part
0 in the cycle after ``dmp_data_valid`` and Gram part 0 two cycles after
``che_h`` word 7. The operands are registered in the next cycle, so the
multipliers start from flip-flops, and the products follow two cycles later.
The alignment shift, the sums of antenna pairs, the final sum with the
rounding half and the saturation in the link register take one cycle each.

Numerics
--------

``h_a,l`` is the 16-bit coefficient of antenna ``a`` and layer ``l`` with the
PRB exponent ``E``, ``y_a`` the 16-bit sample with exponent ``e_a``.

RE part ``p``, lane ``j`` is layer ``l = 8p + j``. With ``Ey = max_a e_a``:

``x = sum_a floor_shift(conj(h_a,l) y_a, Ey - e_a)``,
``lane = sat(round_shift(x, 11), 24)``, exponent ``E + Ey + 11``.

The complex products are exact (33-bit) and ``x`` is 35-bit. If ``E`` is
``EXP_EMPTY``, the H is missing or ``dmp_data_ok`` is clear, every lane is 0
and the exponent is ``EXP_EMPTY``.

Gram part ``p``, lane ``j`` is entry ``n = 8p + j`` of the upper triangle in
row-major order: ``(0,0), (0,1), ..., (0,15), (1,1), ..., (15,15)``. For entry
``(r, c)``:

``g = sum_a conj(h_a,r) h_a,c``, ``lane = sat(round_shift(g, 11), 24)``,
exponent ``2E + 11``,

or zero lanes with exponent ``EXP_EMPTY`` when ``E`` is ``EXP_EMPTY``. All
exponents are limited to the int8 range. No value inside the formats
saturates: ``|x|`` and ``|g|`` are below ``2^33``.

Testing
-------

``dv/unit/mf`` drives random H words through the H RAM read port (a
behavioural model in the testbench answering ``HRAM_RD_LAT`` cycles after the
request) and through ``che_h_*``, and random data REs with random exponents,
including a PRB without a prefetch (missing H), an RE with ok clear and a PRB
with the empty exponent. ``gen_mf.py`` writes the stimulus. The testbench
checks the cycle, tag and part of every link word exactly, and
``check_mf.py`` compares every lane with float64 ``H^H y`` and ``H^H H``
scaled by the link exponent, and the noise fields exactly. The tolerance of a
lane is 0.75 LSB of the link exponent per component (the final rounding) plus,
for RE words, ``4 * 2^(E + Ey)`` for the alignment floor of the four
antennas.
