esm_fft
=======

``esm_fft`` turns the gained body samples of one slice (four antennas,
interleaved) into the frequency-domain bins of each symbol and holds them in
the reorder RAM until the demapper has read them. It contains a radix-2
decimation-in-frequency front stage, two four-channel radix-2^2 single-path
delay-feedback (SDF) paths of N/2 points (path A for the even bins, path B for
the odd bins) and the reorder store with its peak tracking. It does not
normalize: the store holds 24-bit values and one exponent per antenna, and the
demapper rounds to 16 bits.

The sizes 1024, 2048 and 4096 are switched per symbol. Every sample carries its
symbol's size code through the pipeline, and a path of a smaller size bypasses
its first stages.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 24 6 14 56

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
   * - ``ing_valid``
     - in
     - 1
     - one body sample in this cycle
   * - ``ing_data``
     - in
     - ``CPLX_W``
     - gained sample, I in bits 15:0, Q in bits 31:16
   * - ``ing_first``
     - in
     - 1
     - first body sample of a symbol (antenna 0), with ``ing_valid``
   * - ``ing_last``
     - in
     - 1
     - last body sample of a symbol (antenna 3), with ``ing_valid``
   * - ``ing_abort``
     - in
     - 1
     - pulse: the symbol in progress is cut and must not be written
   * - ``ing_size``
     - in
     - ``FFT_SIZE_W``
     - size code of the symbol, sampled with ``ing_first``
   * - ``ing_sym``, ``ing_slot``
     - in
     - ``SYM_W``, ``SLOT_W``
     - symbol and slot number, sampled with ``ing_first``
   * - ``dmp_rd_en``
     - in
     - 1
     - read one bin of the reorder RAM
   * - ``dmp_rd_bin``
     - in
     - ``BIN_W``
     - bin to read, 0 to N-1 (bin N/2 is DC)
   * - ``fft_rd_data``
     - out
     - 192
     - the four antennas of the bin, ``FFT_RD_LAT`` (2) cycles after the
       request. Antenna ``a`` at ``[a*48 +: 48]``, I in the low 24 bits.
       The output holds its value between reads.
   * - ``fft_rd_exp``
     - out
     - ``4*FFT_EXP_W``
     - exponent of antenna ``a`` at ``[a*4 +: 4]``
   * - ``fft_rd_sym``, ``fft_rd_slot``
     - out
     - ``SYM_W``, ``SLOT_W``
     - identity of the symbol held in the reorder RAM
   * - ``fft_rd_ok``
     - out
     - 1
     - the reorder RAM holds a complete symbol

The status outputs change only when a write ends (exponents, symbol, slot and
``fft_rd_ok`` set) and when a write starts (``fft_rd_ok`` cleared). They are
stable from the end of one symbol's write to the start of the next write.

Operation
---------

Input
~~~~~

The input counts the samples of a symbol from ``ing_first``. Sample ``j``
(0 to 4N-1) is antenna ``j mod 4`` at time index ``n = floor(j / 4)``. The
symbol is complete at sample 4N-1, which is the one that carries
``ing_last``. Samples are accepted in any cycle with ``ing_valid``, so any
cadence and any gap pattern is handled. A sample with ``ing_valid`` and no
symbol in progress is ignored. A sample with ``ing_first`` while a symbol is
in progress starts the new symbol and cuts the old one as if ``ing_abort``
had come.

Front stage
~~~~~~~~~~~

During the first half of the symbol (``n < N/2``) the samples are written to
the front RAM, two samples of consecutive ``j`` per 64-bit word, written with
the odd sample. During the second half each sample reads its partner
(``j - 2N``): the even sample reads the word and the odd sample takes the
other half of the same word. The RAM is therefore accessed at most once per
sample and never read and written in one cycle.

The butterfly of each second-half sample produces one token for path A (the
sum) and one for path B (the difference, rotated by ``W_N^n``) in the same
cycle, so both paths run in lockstep.

Paths and drain
~~~~~~~~~~~~~~~

A path moves one token (one antenna sample) whenever a token arrives at its
input, and every delay line, counter and butterfly of the path is advanced by
tokens, not by cycles. A path of N/2 points holds ``2N - 4`` tokens of a
symbol, so its first output comes with its ``(2N-4)``-th input token. After
the last real token of a symbol, the front stage inserts ``2N - 4`` zero
tokens, one in every cycle that has no real token, so the paths drain at one
token per cycle without waiting for the next symbol. A real token of the next
symbol that arrives before the drain is over takes the place of a zero token.
This is correct only when both symbols have the same size, which the
transition check of the commit guarantees.

Every path token carries a first flag (on the symbol's first token) and the
size code. Each stage restarts its block counter on the first flag, so a
symbol never depends on the tokens of the symbol before it.

Reorder store
~~~~~~~~~~~~~

The path output ``p`` (0 to N/2-1 per antenna, in token order) is bin
``k = bitrev_m(p)`` of its N/2-point transform, where ``m = log2 N - 1`` and
``bitrev_m`` reverses the ``m`` low bits. Path A writes bin ``2k`` in the even
bank, path B bin ``2k+1`` in the odd bank, both at bank address ``k`` and in
the same cycle, once the fourth antenna of the bin has arrived. A bank word
holds the four antennas of one bin. The demapper reads bin ``b`` from bank
``b mod 2`` at address ``floor(b / 2)``.

The banks are single-ported. A write and a read of the same bank must not meet
in one cycle (the timeline makes sure they never do). If they do, the write is
performed and the read returns undefined data.

Peak and exponent
~~~~~~~~~~~~~~~~~

While a symbol is written, each antenna's peak detector ORs the absolute
values of the I and Q components of every stored bin into a 24-bit
accumulator. Because the bit length of an OR is the bit length of the largest
operand, ``bitlen(acc)`` equals ``bitlen(peak)`` with ``peak`` the largest
``mag`` of the antenna. The exponent is ``max(0, bitlen(acc) - 15)``, which is
the smallest ``e >= 0`` with ``peak < 2^(15+e)`` of the numerics document. It
is at most 9.

Abort
~~~~~

A symbol cut by ``ing_abort`` (or by a new ``ing_first``) writes nothing, and
the status outputs, ``fft_rd_ok`` included, keep the values of the symbol
before it. If the cut comes in the second half, the front stage fills the
rest of the symbol with zero tokens and then drains as usual, so the paths stay
aligned to their blocks, and the store ignores the outputs of that symbol.

One case writes: the first output of a symbol leaves the path with its
``(2N-4)``-th token, before its last three samples are in. If the symbol is
cut after that (the abort or a new first marker arrives within the last three
samples of the body, later than the path latency after the
``(4N-4)``-th sample), some bins of the cut symbol have been written.
``fft_rd_ok`` is then low, because it was cleared when the write started.

Pipeline and latencies
----------------------

.. list-table::
   :header-rows: 1
   :widths: 40 14 46

   * - Step
     - Cycles
     - Note
   * - Input register, front RAM access, butterfly, sign
     - 4
     - second-half sample to front token
   * - Front rotation (B), matching delay (A)
     - 7
     -
   * - Path: 11 butterfly stages
     - 11
     - one per stage, bypassed stages included
   * - Path: 5 rotations
     - 35
     - 7 each, also where the twiddle is 1
   * - Scaling, saturation, word assembly, RAM write
     - 3
     - path output to the bank write
   * - Read port
     - 2
     - ``FFT_RD_LAT``

The drain takes ``2N - 4`` cycles after the last input sample, so the last
bank write of a symbol comes ``2N + 56`` cycles after the cycle in which its
last sample (``ing_last``) is presented, at every size and cadence. The limit
is ``T_s + 2N + 128``, because the readout starts at ``T_s + R_N`` and a port
may lag by ``PORT_SKEW_MAX``. The unit testbench measures the figure for
every symbol (``dv/unit/fft/tests.list``).

Memories
--------

.. list-table::
   :header-rows: 1
   :widths: 30 22 48

   * - Memory
     - Words x bits
     - Note
   * - Front RAM
     - 4096 x 64
     - two raw input samples per word
   * - Path stage, delay D = 1024 to 128
     - 2D x 4 (18 + i)
     - per path; stage ``i`` = 1 to 4 has ``D = 2^(11-i)``; two samples
       per word, read on even and written on odd tokens
   * - Path stage, delay D = 64 to 1
     - 4D x 2 (18 + i)
     - per path, stages 5 to 11; one sample per word
   * - Reorder banks, even and odd
     - 2 x 2048 x 192
     - four antennas of one bin per word

The front RAM, the reorder banks and the delay lines of stages 1 to 4 use
``esm_ram_sp``. A delay line of ``4D`` tokens in one of them reads, on token
``2i``, the word of tokens ``2i+2`` and ``2i+3`` and writes, on token
``2i+1``, the word of tokens ``2i`` and ``2i+1``.

The delay lines of stages 5 to 11 use ``esm_ram_1r1w`` with one sample per
word. Each token writes its own slot and reads the slot of the next token,
whose word the RAM holds at its output until that token comes, so tokens may
arrive in any cycle. Lines of 32 tokens and more (stages 5 to 8) are
register-file macros, and the three shortest lines (16, 8 and 4 tokens) stay
in registers, where a macro would cost more than it saves. The stage keeps
no hold or prefetch register for these lines.

.. list-table::
   :header-rows: 1
   :widths: 18 22 30 30

   * - Stage
     - Line
     - Before
     - Now
   * - 5
     - 256 x 46
     - 2 ``fakeram7_128x64``
     - 2 ``fakeregfile_128x64``
   * - 6
     - 128 x 48
     - 2 ``fakeram7_128x64``
     - 1 ``fakeregfile_128x64``
   * - 7
     - 64 x 50
     - 3,200 register bits
     - 1 ``fakeregfile_64x64``
   * - 8
     - 32 x 52
     - 1,664 register bits
     - 2 ``fakeregfile_32x46``
   * - 9 to 11
     - 16 x 54, 8 x 56, 4 x 58
     - 1,544 register bits
     - 1,544 register bits

The twiddle table (``esm_twiddle_rom``, 513 entries of two 18-bit values)
stays in logic in each of the eleven rotations. Alone it synthesizes to
1,221 cells and 118 um2 (``make synth UNIT=esm_twiddle_rom``), where a RAM
of 513 x 36 bits would take five ``fakeregfile_128x64`` macros (1,405 um2).

Synthesis
---------

``make synth UNIT=esm_fft`` at the slow corner, before and after the delay
lines of stages 5 to 8 moved to register files (the area includes the
macros):

.. list-table::
   :header-rows: 1
   :widths: 16 12 12 12 12 12 24

   * - Delay lines
     - Slack (ps)
     - Cells
     - Registers
     - SRAM macros
     - Area (um2)
     - Latest path
   * - stages 7 to 11 in registers
     - 31
     - 123,672
     - 26,805
     - 182
     - 92,970
     - even path stage 10 select (``odd_q``) to the odd path output register
   * - stages 9 to 11 in registers
     - 20
     - 79,092
     - 14,150
     - 186
     - 86,058
     - product stage of the stage 9 rotation (``b_re_s1`` to ``im_re_high_s2``)

The whole slice (``make synth UNIT=esm_slice``), with this change and the
readback FIFO in a register file, went from 528,794 cells, 113,430 registers,
563 SRAM macros and 290,911 um2 (slack 24 ps) to 468,727 cells,
96,801 registers, 573 SRAM macros and 282,220 um2. Its slack was then
-0.4 ps on a smoothing sum of the estimator. After the estimator's stores
moved to register files as well, the same target gives 364,443 cells,
67,319 registers, 615 SRAM macros and 270,220 um2, with 11 ps to spare on a
pilot product of the estimator.

Numerics
--------

All values are integers. The operators are those of the numerics document. A
complex product is formed exactly and rounded once per component. No value
overflows its register (the widths are in the last table), so a model with
unbounded integers is bit-true. Antennas are independent. For one antenna,
with ``N`` the size, ``L = log2 N``, ``M = N/2`` and ``x[n]`` the complex
input sample (I + jQ, int16) for ``n = 0`` to ``N-1``:

Twiddle table
~~~~~~~~~~~~~

``T(e)``, for ``e = 0`` to 4095, is the complex int18 value
``round(65536 cos(2 pi e / 4096)) - j round(65536 sin(2 pi e / 4096))``, that
is ``W_4096^e`` with 16 fraction bits. ``round`` is to the nearest integer in
float64. No entry is within 0.0005 of a tie, so the rounding rule does not
matter. ``T(0) = 65536`` exactly. The generated table holds the first octant
(``e = 0`` to 512) and the others follow by symmetry, which gives the same
values. The rotation is

``rot(z, e) = round_shift(Re(z T(e)), 16) + j round_shift(Im(z T(e)), 16)``

and ``rot(z, 0) = z``.

Front stage
~~~~~~~~~~~

For ``n = 0`` to ``M-1``, with ``s = (-1)^n``:

* ``a[n] = s (x[n] + x[n+M])`` to path A,
* ``b[n] = rot(s (x[n] - x[n+M]), n * 4096 / N)`` to path B.

The factor ``s`` is the negation of the odd input samples (``M`` is even, so
``x[n]`` and ``x[n+M]`` have the same sign factor).

Path
~~~~

Each path applies the same steps to its sequence ``y[p]``, ``p = 0`` to
``M-1`` (``a`` for path A, ``b`` for path B). The stages have the delays
``D = 1024, 512, 256, ..., 2, 1``. Stage ``D = 1024`` is active only at 4096,
stage ``D = 512`` at 2048 and 4096, and all others always. A bypassed stage
and its rotation do nothing. An active stage of delay ``D`` replaces, in every
block of ``2D`` samples starting at ``B`` and for ``i = 0`` to ``D-1``:

* ``y[B+i]`` by ``y[B+i] + y[B+i+D]``,
* ``y[B+i+D]`` by ``y[B+i] - y[B+i+D]``, then, if ``D`` is 512, 128, 32, 8
  or 2 and ``i >= D/2``, by that difference times ``-j``
  (``(re, im)`` becomes ``(im, -re)``).

After each active stage with ``D`` = 1024, 256, 64, 16 or 4, every sample is
rotated, ``y[p]`` by ``rot(y[p], e(p))``, with ``E = D`` and

* ``P = p mod 4E``, ``r1 = P mod E``, ``r2 = floor(P / E) mod 2``,
  ``h = floor(P / 2E) mod 2``,
* ``h`` taken as 0 for ``D = 1024``, and for ``D = 256`` at size 1024,
* ``e(p) = r1 (h + 2 r2) * 4096 / (4E)``.

The stages with ``D`` = 512, 128, 32, 8, 2 and the one after each are the two
butterflies of a radix-2^2 step, and the rotation after the pair is the
twiddle of that radix-4 step. The stage ``D = 1024`` at 4096 and the stage
``D = 256`` at 1024 are single radix-2 stages (``h = 0`` turns their rotation
into ``W_2D^(p mod 2D - D)`` on the difference half).

Output
~~~~~~

With ``z[p]`` the sequence after stage ``D = 1`` and ``m = L - 1``, the stored
value of bin ``2 bitrev_m(p)`` (path A) or ``2 bitrev_m(p) + 1`` (path B) is

``sat(round_shift(Re z[p], L - 7), 24) + j sat(round_shift(Im z[p], L - 7), 24)``.

The shift is 3, 4 and 5 at 1024, 2048 and 4096 points. Since
``|z| <= N 2^15.5``, the scaled value stays below ``2^22.5`` and the
saturation never acts. In exact arithmetic the stored value is
``DFT(s x)[k] * 2^-(L-7)`` with ``s = (-1)^n``.

Widths
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 44 20 36

   * - Value
     - Width (I and Q)
     - Bound
   * - input sample
     - 16
     -
   * - front RAM
     - 16
     - raw samples, sign applied after the butterfly
   * - ``a``, ``b``
     - 18
     - ``|value| <= 2^16.5 (1 + 2^-16)``
   * - after path stage ``i`` (1 to 11) and its rotation
     - 18 + i
     - ``|value| < 2^(16+i)``
   * - twiddle
     - 18
     - 16 fraction bits
   * - stored value
     - 24
     - below ``2^22.5``

The bound follows because a value after ``k`` radix-2 steps is a sum of at
most ``2^k`` inputs of modulus at most ``2^15.5``, each rotation scales by at
most ``1 + 2^-16`` and adds at most ``2^-0.5``, and the margin to the register
limit is a factor of ``2^0.5``.

Error against the exact transform
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Let ``X[k] = DFT(s x)[k] * 2^-(L-7)`` in float64 and ``Y[k]`` the stored
value. Two error sources exist before the final rounding: the rounding of each
rotation (each component uniform in ``[-0.5, 0.5)``, modulus at most
``2^-0.5``) and the twiddle quantization (``|T(e) 2^-16 - W^e|`` at most
``2^-16.5``). A rotation site after ``k`` radix-2 steps leaves ``b = L - k``
steps, which add up ``2^b`` of its errors in every bin. With ``A`` the largest
input modulus of the antenna and the sites of the size (front ``k = 1``, then
the rotations after active path stages, the path stages counting from
``k = 2``), the rigorous bound per component in store units is

``|Y - X| <= 0.5 + 1.001 * 2^-(L-7) * sum over sites of 2^b (2^-0.5 + 2^k A 2^-16.5)``

with these ``k`` per site:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Size
     - ``k`` of the rotation sites
   * - 4096
     - 1 (front), 2, 4, 6, 8, 10
   * - 2048
     - 1, 3, 5, 7, 9
   * - 1024
     - 1, 2, 4, 6, 8

The bound is far from what random signals reach, because it adds every error
at its largest with the same phase. The expected error power per bin (complex,
store units squared) is about

``P_e = 1/6 + 2^-2(L-7) * sum over sites of 2^b (1/6 + 2^k S 2^-32 / 6)``

with ``S`` the mean ``|x|^2`` of the antenna's input. It counts the rotation
rounding (variance ``1/12`` per component), the twiddle error (variance
``2^-32 / 12`` per component) and the final rounding. It overestimates
somewhat, because positions with ``e = 0`` rotate exactly.

The unit testbench checks every bin of every antenna against the hard bound,
requires the measured error power of each antenna to be at most ``2 P_e``,
and reports the worst error and the signal-to-error ratio per size
(``make -s sim TB=tb_esm_fft ...``, lines in ``dv/unit/fft/tests.list``).

Reset and clear
---------------

``rst_n`` and ``reg_dp_clear`` return the input counter, the front token
generator, all path counters and first flags, the store counters and the
status outputs (``fft_rd_ok`` low, exponents, symbol and slot zero) to their
idle state. Tokens in flight are discarded. The RAM contents are not cleared,
and a symbol that starts after the clear never uses them before it has
written them.
