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

Both modules sit in ``esm_slice``. The accumulator is built when ``OPT_CAL``
is set, and the readback when ``OPT_CAL`` or ``OPT_EXPORT`` is set. A left-out
module leaves its outputs idle (``rb_valid`` low, data zero) and ignores its
inputs.

Slice ports
-----------

.. list-table::
   :header-rows: 1
   :widths: 30 8 22 40

   * - Port
     - Dir
     - Width
     - Description
   * - ``cal_run_active``
     - in
     - 1
     - a calibration run is in progress
   * - ``cal_run_step``
     - in
     - ``CAL_STEP_W``
     - step ``u`` of the transmitting group
   * - ``cal_run_buf``
     - in
     - 1
     - accumulation buffer of the group
   * - ``rb_req_valid``
     - in
     - 1
     - broadcast request, one-cycle pulse
   * - ``rb_req_kind``, ``rb_req_bank``
     - in
     - ``RB_KIND_W``, 1
     - ``RB_KIND_H`` with the H RAM bank, or ``RB_KIND_CAL`` with the buffer
   * - ``rb_req_prb``, ``rb_req_words``
     - in
     - ``PRB_W``, ``RB_WORDS_W``
     - PRB of an H request, word count of a calibration request (1 to 32)
   * - ``rb_valid``, ``rb_data``, ``rb_exp``, ``rb_ok``
     - out
     - 1, ``RB_DATA_W``, ``EXP_W``, 1
     - readback FIFO head, straight from registers
   * - ``rb_pop``
     - in
     - 1
     - remove the head; taken only in a cycle with ``rb_valid``, and held
       by the multiplexer until then

The three run inputs must be constant from the first RE of a calibration
symbol on ``dmp_pilot_*`` until its last RE has passed, which the calibration
unit's ``CAL_ADVANCE_DELAY`` provides. An H request is 8 words whatever
``rb_req_words`` says. You must keep at most two H requests (16 words)
outstanding in a slice, and send a calibration request only when every word
of earlier requests has been popped. The bound checker flags a request that
breaks either rule.

Accumulator
-----------

``esm_calacc`` taps the demapper's ``dmp_pilot_*`` outputs beside the
estimator and takes the REs of kind CAL while ``cal_run_active`` is set. Its
internal ports are the following.

.. list-table::
   :header-rows: 1
   :widths: 30 8 22 40

   * - Port
     - Dir
     - Width
     - Description
   * - ``reg_desc0``, ``reg_desc1``
     - in
     - ``DESC_W``
     - descriptor banks; ``D_CAL`` subbands and subband size of the RE's bank
   * - ``dmp_pilot_*``
     - in
     - see the estimator
     - pilot and calibration REs with exponents, ok flag, tag and RE control
   * - ``cal_run_active``, ``cal_run_step``, ``cal_run_buf``
     - in
     - 1, ``CAL_STEP_W``, 1
     - run position
   * - ``rbs_crd_valid``, ``rbs_crd_buf``, ``rbs_crd_entry``
     - in
     - 1, 1, 5
     - read command for one entry (pulse)
   * - ``cac_rd_grant``
     - out
     - 1
     - the oldest waiting command is read in this cycle
   * - ``cac_rd_valid``, ``cac_rd_data``, ``cac_rd_exp``, ``cac_rd_ok``
     - out
     - 1, ``RB_DATA_W``, ``EXP_W``, 1
     - normalized word, 4 cycles after the grant

Schedule
~~~~~~~~

Cycle ``t`` is the cycle in which the RE is on ``dmp_pilot_*``.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Cycle
     - Step
   * - ``t + 1``
     - RE registered, subband counter, transmitting antenna and entry,
       ok flag update, first multiplier stage
   * - ``t + 3``
     - entry read from the sum RAM, products complete
   * - ``t + 4``
     - products shifted by the exponents, low 28 bits of each sum added
       (or the old sum replaced by zero for the first RE of an entry)
   * - ``t + 5``
     - high 36 bits added with the carry
   * - ``t + 6``
     - entry written

The subband counter restarts at PRB 0 and steps at the first RE of each PRB
whose PRB count within the subband reaches ``SB_PRBS``. It relies on the
scheduler's readout order, every PRB from 0 up in subcarrier order.

The read of an entry and its write are three cycles apart, and an RE of the
same entry comes at the earliest four REs (eight cycles) later, so the sum
needs no forwarding. The bound checker asserts that no entry is read while
its sum is still in the pipeline. Read commands wait in a queue of two and
the oldest is read in any cycle in which the accumulation does not read, so
reads get at least every second cycle during a symbol and every cycle between
symbols. The sender must never have more than two commands waiting, counting
a command as taken at its grant, which depends on the accumulator's
registers only. The normalizing read takes
four cycles: RAM read, the OR over the eight values of every bit that differs
from the bit above it, the position of the highest such bit above bit 22
(which is ``x``), and the arithmetic shift.

Storage
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - Memory
     - Size
     - Use
   * - Sum RAM
     - 64 x 512 bits, ``esm_ram_1r1w``
     - address ``32 B + n``, value ``2r`` (I) and ``2r + 1`` (Q) at
       ``[64 v +: 64]``
   * - Ok flags
     - 2 bits, registers
     - one per buffer

Slice readback
--------------

``esm_rbslice`` registers the broadcast request on entry. An H request joins
a queue of two, and the sequencer reads the eight words of the queue head
from the estimator's readback port (``rbs_hrd_*``, ``che_rbrd_*``) in word
order. A calibration request sets the buffer and a count, and the sequencer
reads entries 0 to ``words - 1`` from the accumulator. A command is sent
only while the FIFO has a free place that no earlier command has claimed (a
credit of 16, less one per command, plus one per pop) and the port's queue
has room (a credit of 2, less one per command, plus one per grant), so a
32-word calibration request is read as the FIFO drains. Commands of one kind
are sent only when every word of the other kind has returned, so the words
enter the FIFO in request order.

.. list-table::
   :header-rows: 1
   :widths: 30 8 22 40

   * - Port
     - Dir
     - Width
     - Description
   * - ``rbs_hrd_valid``, ``rbs_hrd_bank``, ``rbs_hrd_prb``, ``rbs_hrd_word``
     - out
     - 1, 1, ``PRB_W``, 3
     - H RAM read command
   * - ``che_rbrd_grant``, ``che_rbrd_valid``, ``che_rbrd_word``,
       ``che_rbrd_exp``
     - in
     - 1, 1, ``RB_DATA_W``, ``EXP_W``
     - grant, and the word ``HRAM_RD_LAT`` (2) cycles after it
   * - ``rbs_crd_*``, ``cac_rd_*``
     - out, in
     - see the accumulator
     - accumulator read commands and words

The FIFO holds ``RB_FIFO_DEPTH`` (16) words of 265 bits (256 data bits, the
exponent and the ok flag). The head word sits in the output registers and the
next word in a spare register, and the words behind them are written to a
16-word ``esm_ram_1r1w``, which tiles six ``fakeregfile_32x46`` macros. A word
goes to the registers when the RAM is empty and a register is free, and to the
RAM otherwise. The RAM is read one word ahead whenever a register will be free
for it, so a pop in every cycle is served from the RAM without a gap, and
``rb_valid`` is high whenever the FIFO holds a word, exactly as with a FIFO in
registers. With the H RAM free, the first word of an H request
is at the head 6 cycles after ``rb_req_valid``, and the first word of a
calibration request 8 cycles after it. After that the FIFO fills at one word
per free read cycle. Every output of the two modules comes from registers or
from registers through a few gates, and no path runs from an input to an
output within a cycle.

A datapath reset empties the FIFO, drops every queued request and returns the
credit to 16, and the accumulator and the estimator drop the reads in
flight. The sum RAM keeps its contents.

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

Testing
-------

``dv/unit/calacc`` runs ``esm_calacc`` and ``esm_rbslice`` together.
``gen_calacc.py`` writes calibration runs of one to three groups with all four
steps, subband counts from 1 to 8 with random subband sizes and both
descriptor banks (the other bank holds different fields), both buffers,
groups back to back, a run abandoned after two symbols and followed by a new
run over its buffer, a directed group whose sums sit on the int24 limits (for
example ``2^23 - 1``, ``2^23``, ``-2^23`` and ``-2^23 - 1``), a 273-PRB group
with full-scale samples and FFT exponents from 8 to 15, symbols
with a cleared ok flag, REs with random extra gaps, and REs to be ignored (a
calibration symbol outside a run and a pilot symbol inside one). It also
writes 48 H requests against random H RAM contents. The testbench models the
H RAM port as a queue of two commands that is busy in half of the cycles at
random, issues each request when
the outstanding rules allow, and pops the FIFO at rates of 100, 50 and 15 %
in turn. ``check_calacc.py`` compares every popped word, exponent and ok flag
with ``calacc_ref.py``, a reference written from the specification on Python
integers. The testbench also fails when a buffer's words leave the FIFO after
the next group has started writing that buffer.

A datapath reset of 16 cycles falls 48 cycles after the last RE of a group,
while that group's buffer is being read (no RE is in flight then). The
testbench drops the open requests, checks that the FIFO, the sequencer, the
reads in flight and the ok flags are back at their reset values, and goes on
with the later runs, whose words are checked as before.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Run
   * - ``calacc_unit``
     - seed 1, simulator
   * - ``calacc_unit_seed5``
     - seed 5, simulator
   * - ``calacc_unit_vl``
     - seed 3, Verilator

Synthesis
---------

Both modules were synthesized alone at the slow corner against the clock of
``syn/esm.sdc``. The slack is that of the synthesis estimate of the layout,
as in the synthesis document.

.. list-table::
   :header-rows: 1
   :widths: 16 28 10 10 10 10 16

   * - Unit
     - Make target
     - Slack (ps)
     - Cells
     - Registers
     - Area (um2)
     - Latest path
   * - esm_calacc
     - ``make synth UNIT=esm_calacc``
     - 1
     - 18,231
     - 3,953
     - 4,627
     - high 36 bits of a sum (``old_high_s5`` to ``write_s6``)
   * - esm_rbslice
     - ``make synth UNIT=esm_rbslice``
     - 53
     - 2,533
     - 622
     - 880
     - ``rb_pop`` to the spare register

The area of ``esm_rbslice`` includes its six macros (613 um2). With the
whole FIFO in registers the same target gave a slack of 80 ps, 16,362 cells,
4,589 registers and 2,426 um2.

The estimator with its readback port (``make synth UNIT=esm_chest``) has a
slack of 15 ps, on a smoothing sum, away from the readback logic.
