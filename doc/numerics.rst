Numerics
========

Every number in the datapath is a two's complement integer, a mantissa, with
an exponent where the text says so. The value of a mantissa ``m`` with
exponent ``e`` is ``m * 2^e``. This document fixes the formats at the unit
boundaries and the rules that every unit uses. The arithmetic inside each unit
(rounding points and internal widths) is fixed in that unit's own document,
precisely enough for a bit-true model.

Operators
---------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Operator
     - Definition
   * - ``floor_shift(x, s)``
     - ``floor(x / 2^s)``, the arithmetic right shift. For ``s <= 0`` it is
       ``x * 2^-s``.
   * - ``round_shift(x, s)``
     - ``floor((x + 2^(s-1)) / 2^s)`` for ``s > 0`` (round half up), ``x``
       for ``s = 0``.
   * - ``sat(x, b)``
     - ``x`` clamped to ``[-2^(b-1), 2^(b-1) - 1]``.
   * - ``bitlen(x)``
     - For ``x >= 0``, the smallest ``b >= 0`` with ``x < 2^b``.
   * - ``mag(z)``
     - ``max(|Re z|, |Im z|)`` of a complex integer.

Complex numbers are operated on component by component unless the text says
otherwise. A complex product is formed exactly from four real products and
rounded once.

Reference scale
---------------

All exponents are relative to the LSB of the FFT reorder store, called the
store unit. A frequency-domain sample ``Y = y * 2^e`` is in store units, an H
coefficient is in store units (a pilot value of magnitude one leaves the scale
unchanged), Gram and matched-filter values are in store units squared, and the
detected layer values are dimensionless ratios to the pilot amplitude.

Formats at the boundaries
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 26 20 54

   * - Quantity
     - Format
     - Meaning
   * - Input sample
     - int16 I, int16 Q
     - ``tdata[15:0]`` is I, ``tdata[31:16]`` is Q
   * - Antenna gain
     - uint16, 14 fraction bits
     - ``0x4000`` is 1.0
   * - Gained sample
     - int16 I and Q
     - ``sat(round_shift(x * g, 14), 16)`` per component. A masked antenna
       gives 0 and no saturation event.
   * - Reorder store
     - int24 I and Q per antenna
     - DFT of the gained, odd-negated body samples, scaled by
       ``2^-(log2 N - 7)`` with the rounding of the FFT document
   * - FFT exponent
     - uint4 per antenna and symbol
     - smallest ``e >= 0`` with ``peak < 2^(15+e)``, where ``peak`` is the
       largest ``mag`` over all N stored bins of that antenna
   * - Demapped sample
     - int16 I and Q, exponent ``e``
     - ``sat(round_shift(v, e), 16)`` per component of the stored ``v``
   * - Pilot value
     - int16 I and Q, 15 fraction bits
     - pilot RAM entry
   * - Smoothing coefficient
     - int16, 14 fraction bits
     - ``0x4000`` is 1.0
   * - H coefficient
     - int16 I and Q, int8 exponent per PRB and slice
     - one exponent for the 64 coefficients (4 antennas, 16 layers) of a PRB
       in a slice
   * - Noise partial
     - uint24 mantissa, int8 exponent, uint3 count
     - sum of the noise estimates of the slice's valid unmasked antennas in
       store units squared, and their number
   * - Link lane
     - int24 I and Q, int8 exponent per word
     - one exponent for the eight lanes of a cycle
   * - Combined lane
     - int28 I and Q, int8 exponent per word
     - the sum of sixteen link lanes, one exponent for the eight lanes of a
       cycle
   * - Empty exponent
     - -128
     - exponent of an absent contribution, never the larger one in an
       alignment
   * - Factor L entry
     - int24 I and Q, int8 exponent per column
     - strictly lower entries of the unit lower ``L``
   * - Factor D^-1 entry
     - uint24 mantissa, int8 exponent
     - reciprocal pivot in 1 / (store units squared)
   * - Layer output
     - int16 I and Q, int8 exponent per PRB
     - ``tuser`` exponent, shared by the 12 REs and 16 layers of a PRB

Alignment rule
--------------

Where two or more block-floating words are added (antenna exponents in the
matched filter, the nodes of the combining tree), the result exponent is the
largest input exponent plus the growth allowance given in the unit document,
each input mantissa is brought to it with ``floor_shift`` by the exponent
difference, and a shift of the mantissa width or more gives 0 or -1 as
``floor_shift`` defines.

The combining tree is the exception, because its bias would reach the Gram
matrix of every PRB. Each node widens its mantissa by one bit instead of
raising the exponent, and brings the smaller input to the larger exponent with
``round_shift``. The tree therefore turns sixteen int24 lanes into one int28
lane whose exponent is the largest slice exponent, and the slice with that
exponent loses nothing. An input with the empty exponent and a zero mantissa
contributes nothing and is never the largest exponent unless all inputs are
empty, in which case the result is zero with the empty exponent plus the
allowance, limited to -128.

Exponents saturate to the int8 range. No case inside the specified operating
range reaches the limits.

Output exponent
---------------

The detection engine computes the 16 layers of each of the 12 REs of a PRB in
its internal format, finds the PRB peak ``mag`` over the active layers of
those REs before rounding, and chooses the output exponent from it as the
detection engine's document states. Values are then
``sat(round_shift(...), 16)``, and a saturation (possible only from rounding
at the peak) is counted. Inactive layers are
output as zero with TKEEP clear.
