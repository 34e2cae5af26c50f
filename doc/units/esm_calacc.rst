Calibration accumulator and slice readback (esm_calacc, esm_rbslice)
====================================================================

Each slice of the full build has one calibration accumulator. It takes the
calibration REs that the demapper sends to the estimator and, during an
active calibration run, adds the products of the received samples and the
conjugate pilot into one complex sum per transmitting antenna, receiving
antenna and subband. The sums are exact. Two accumulation buffers alternate
by the parity of the transmitting group, so the calibration unit can read one
group's sums over the readback bus while the next group accumulates.

The slice readback answers the broadcast requests of the readback bus. It
reads the eight H RAM words of a PRB through a low-priority port of the
estimator, or a number of calibration entries through the accumulator's
normalizing read port, and queues the words in its readback FIFO, whose head
the readback multiplexer pops.

Numerics
--------

The operators are those of the numerics document. ``u`` is the step
(``cal_run_step``, 0 to 3) and ``B`` the accumulation buffer
(``cal_run_buf``) broadcast by the calibration unit, both constant while the
REs of a symbol are in flight. ``S`` and ``SB_PRBS`` are the subband count and
subband size of the descriptor bank named by the RE's tag (``D_CAL``).

Accumulation
~~~~~~~~~~~~

An RE takes part when it is of kind CAL, ``cal_run_active`` is set, and its
subband ``b = floor(p / SB_PRBS)`` is below ``S``, where ``p`` is the PRB of
the tag. For such an RE of active subcarrier ``k`` (``ctl.re``), with the
demapped samples ``y_r`` (int16 I and Q) and FFT exponents ``e_r`` of the
four receive antennas ``r`` and the pilot ``p_k`` (int16 I and Q, from
``ctl.pilot``):

* the transmitting antenna is ``a = (k - u) mod 4``, and the entry is
  ``n = 4 b + a``;
* each antenna contributes the exact product
  ``c_r = (y_r * conj(p_k)) * 2^e_r``, that is
  ``Re c_r = (yI pI + yQ pQ) 2^e_r`` and ``Im c_r = (yQ pI - yI pQ) 2^e_r``;
* the sum ``A[B][n][r]`` becomes ``A[B][n][r] + c_r``, except for the RE
  that comes first for its entry in a step-0 symbol, which sets
  ``A[B][n][r] = c_r``.

The REs of a symbol arrive in subcarrier order from ``k = 0``, so the RE that
comes first for entry ``n`` in step 0 is one of the four REs ``k`` with
``p = b SB_PRBS`` and ``k mod 12 < 4``. After the four symbols of a group, an
entry therefore holds the sum over the group's four symbols of the products
of its subband and transmitting antenna, as the specification defines it.

Each component of ``c_r`` is at most ``2^46`` in magnitude, and an entry
sums at most 3,276 of them (a quarter of 3,276 subcarriers in each of four
symbols), so every I and Q sum is below ``2^58`` in magnitude. The sums are
kept as 64-bit two's complement (``CAL_ACC_W``) and never saturate or wrap.
Because the pilot keeps its 15 fraction bits, a sum is in store units times
``2^15`` for a pilot of magnitude one.

Entries of a buffer at ``4 S`` and above are neither written nor defined
while the buffer serves a run with ``S`` subbands. An RE whose subband is ``S``
or more is dropped, which a committed descriptor never produces.

Ok flag
~~~~~~~

Each buffer has an ok flag. The first RE of a step-0 symbol (``k = 0``) of an
active run sets the flag of buffer ``B`` to the RE's ok flag, and every later
calibration RE of the run ANDs its ok flag into it. The hard reset and the
datapath reset clear both flags.

Normalized read
~~~~~~~~~~~~~~~

Entry ``n`` of buffer ``B`` is read as one readback word. With ``v`` ranging
over the eight values ``Re A[B][n][r]`` and ``Im A[B][n][r]`` (``r`` = 0 to 3):

* ``x`` is the smallest integer ``x >= 0`` for which
  ``-2^23 <= floor_shift(v, x) <= 2^23 - 1`` holds for all eight values;
* lane ``r`` of the word (bits ``48r+47:48r``) holds
  ``floor_shift(Re A, x)`` in bits ``48r+23:48r`` and
  ``floor_shift(Im A, x)`` in bits ``48r+47:48r+24``, each as int24;
* the word's exponent is ``x`` (int8, 0 to 40) and its ok flag is the ok flag
  of buffer ``B`` when the entry is read.

The value of lane ``r`` is ``mantissa * 2^x`` in the units of the sums.
Equivalently, ``x = max(0, w - 24)``, where ``w`` is the largest
two's complement width (sign included) of the eight values. The floor shift
is not rounded.

H words
~~~~~~~

An H readback word is the H RAM word as the estimator wrote it: 256 bits of
eight int16 I and Q coefficients, with the PRB exponent as the word's
exponent. Its ok flag is 1.
