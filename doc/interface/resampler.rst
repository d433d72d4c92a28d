Resampler and timing
====================

The resampler (``vn_resampler``) turns the sample groups from ingest into vectors of 8 samples per
tributary at 2 samples per symbol. Each tributary has its own input buffer of 256 samples. A
32-bit NCO steps through the record at ``rec_cfg_i.ratio`` input samples per output sample, and
32 cubic interpolators (8 outputs for each of the 4 tributaries) produce up to one output
vector per clock. The resampler is the first unit of the vector pipeline. It places the start, end,
error, commit and flush marks that every later unit carries along, and it returns the sample and
output credits that ingest issues against.

A timing loop tracks the sample clock of the record. Its detector works on the resampler's own
output, and its correction changes the step of later vectors in vector time (see Closed timing
loop). With ``timing_closed`` cleared the step is the record's ratio for the whole record.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 24 6 18 52

   * - Port
     - Dir
     - Type
     - Function
   * - ``clk_i``
     - in
     - 1
     - Clock.
   * - ``rst_ni``
     - in
     - 1
     - Asynchronous active-low reset of every control state.
   * - ``clear_i``
     - in
     - 1
     - Synchronous clear. Returns every control state to its reset value and wins over
       ``rec_start_i`` in the same clock.
   * - ``rec_start_i``
     - in
     - 1
     - One-clock pulse that starts a record. Only accepted while no record is running.
   * - ``rec_cfg_i``
     - in
     - ``vn_rec_cfg_t``
     - Record-class settings. Only ``ratio`` is used. It must be stable from ``rec_start_i`` to
       the end of the record.
   * - ``blk_act_i``, ``blk_pend_i``
     - in
     - ``vn_blk_cfg_t``
     - Active and pending block-class sets. The timing fields and ``bps_phases`` (issue rate)
       are used.
   * - ``block_log2_i``
     - in
     - 4
     - Block length for commit markers, in vectors, as a power of two.
   * - ``grp_i``
     - in
     - ``vn_grp_t``
     - Sample group from ingest, 0 to 16 samples per tributary with a count.
   * - ``samp_credit_ret_o``
     - out
     - 5
     - Sample credits returned this clock, per tributary (0 to 16).
   * - ``ocred_ret_valid_o``, ``ocred_ret_o``
     - out
     - 1, 16
     - Output credit return for one data vector, ``r - S_min`` in two's complement.
   * - ``s_min_o``, ``s_min_valid_o``
     - out
     - 6, 1
     - Smallest whole number of input samples one output vector can retire, and its valid flag.
   * - ``commit_req_i``
     - in
     - 1
     - Request to place a commit marker.
   * - ``commit_launch_o``, ``commit_vidx_o``
     - out
     - 1, 32
     - Pulse when a commit marker is placed, and the record vector index that carries it.
   * - ``vec_o``
     - out
     - ``vn_vec_rs_t``
     - Output vector with sideband.
   * - ``timing_step_o``
     - out
     - 32
     - Step of the data vector issued last (TIMING_STEP).
   * - ``timing_integ_o``
     - out
     - 32
     - Integrator of the timing loop after its latest update, two's complement (TIMING_INTEG).

Input groups
------------

A record starts with ``rec_start_i``. Groups then arrive on ``grp_i`` with ``valid`` set, at most
one per clock, each carrying ``count`` samples (0 to 16) in ``samp[k][0]`` to
``samp[k][count-1]`` for every tributary k (0 XI, 1 XQ, 2 YI, 3 YQ). The samples of a record are
numbered from 0 in arrival order. The first group of a record has ``first`` set. The group that
ends the record's input has ``last`` set, and also ``err`` when the input was truncated by a bus
error. Every group is written, including its samples when ``last`` or ``err`` is set. N denotes
the number of samples per tributary that the record delivered, counted up to and including the
``last`` group.

Ingest must never have more than 256 samples per tributary outstanding, counting every sample
it has sent minus every sample credit returned on ``samp_credit_ret_o``. A group is written into
the buffer one clock after it arrives.

Sample positions
----------------

The record's step is its ratio clamped to the supported range:

``step = min(max(rec_cfg_i.ratio, 0x0A00_0000), 0x4000_0000)``

It is an unsigned number with 28 fraction bits, from 0.625 (1.25 samples per symbol) to 4.0 (8
samples per symbol). Data vector n uses its own step ``s_n``, which is ``step`` while the timing
loop is open and is set by the loop otherwise. Output sample ``j = 8n + k`` (k = 0 to 7) sits at
input position

``p_j = P_n + k * s_n``, with ``P_0 = 0`` and ``P_{n+1} = P_n + 8 * s_n``

exactly, in units of 2**-28 samples. Output sample 0 sits on input sample 0, and the NCO
accumulates without rounding. With the loop open this is ``p_j = j * step``, and a record yields
``ceil(N / step)`` valid output samples (``ceil(N * 2**28 / ratio)``). Output sample j is valid
when ``floor(p_j) < N``.

In hardware the NCO keeps only the fraction ``P_n mod 1`` and the buffer read pointer keeps the
integer part. The 8 positions of a vector are formed from that fraction plus ``k * s_n``. The
integer advance from one vector to the next, ``floor(P_{n+1}) - floor(P_n)``, lies between 5 and
32, and the fraction wraps correctly at both ends of the range (at step 4.0 it is constant).

Interpolator
------------

Output sample j is a Catmull-Rom cubic (the Keys cubic convolution kernel with a = -0.5) through
the four input samples around its position. Let ``i = floor(p_j)`` and ``m = floor(frac(p_j) *
2**12)``, the fraction truncated to 12 bits (0 to 4095). The four samples are ``x[i-1]``,
``x[i]``, ``x[i+1]`` and ``x[i+2]``. A sample with an index below 0 or at or above N reads as 0.

Every step below uses integer arithmetic with exact intermediate results. ``R(v, s)`` is
``floor((v + 2**(s-1)) / 2**s)``, a rounding to nearest with ties toward plus infinity.

#. Coefficients, exact and at twice their value:

   * ``D0 = 2 * x[i]``
   * ``D1 = x[i+1] - x[i-1]``
   * ``D2 = 2 * x[i-1] - 5 * x[i] + 4 * x[i+1] - x[i+2]``
   * ``D3 = -x[i-1] + 3 * x[i] - 3 * x[i+1] + x[i+2]``

#. Horner evaluation with 4 guard bits:

   * ``h2 = 16 * D2 + R(D3 * m, 8)``
   * ``h1 = 16 * D1 + R(h2 * m, 12)``
   * ``h0 = 16 * D0 + R(h1 * m, 12)``

#. Output: ``y = sat12(R(h0, 5))``, where ``sat12`` saturates to -2048 to 2047.

The intermediates fit 21-bit signed values for any 12-bit input, so nothing saturates before the
output. At m = 0 the output equals ``x[i]`` exactly. The kernel gains up to 1.25, so inputs near
full scale can saturate the output.

Vectors
-------

Data vector n of a record (the record vector index, 0 for the first) holds output samples 8n to
8n + 7 in ``samp[k][0]`` to ``samp[k][7]``. The record's data vectors run from vector 0 up to the
last vector with at least one valid sample. An empty record (N = 0) has exactly one data vector.

.. list-table:: Sideband of the vectors of one record
   :header-rows: 1
   :widths: 30 70

   * - Vector
     - Sideband
   * - Vector 0
     - ``sor`` set.
   * - Last data vector
     - ``eor`` set, ``nvalid`` the number of valid samples (1 to 8, or 0 for an empty record),
       ``err`` set when the input ended with ``grp_i.err``. Samples from ``nvalid`` on are 0.
   * - Other data vectors
     - ``nvalid`` = 8.
   * - Any data vector
     - ``commit`` set when it carries a commit marker.
   * - Flush vectors
     - 11 vectors after the last data vector, with ``flush`` set, every other sideband bit 0 and
       every sample 0.

A vector can carry ``sor`` and ``eor`` together. ``leadin`` is never set by the resampler. F = 11
is the look-ahead of the chain (MIMO 1, butterfly 2, phase search 8 vectors).

The samples that data vector n retires are those with an index from ``floor(P_n)`` up to
``floor(P_{n+1}) - 1``. The last data vector retires every sample left, so the retired counts of
a record add up to N. The retired count of vector n is written r below.

Issue rules
-----------

A data vector is issued only when the buffer holds every sample it reads and, unless the input
has ended, also the first sample of the next vector (index ``floor(P_{n+1})``). The end mark
therefore always falls on a vector that is issued after the input has ended, and the empty-record
vector is the only data vector with ``nvalid`` = 0. The flush vectors follow the last data
vector directly.

At most one vector is issued per clock. While ``blk_act_i.bps_phases`` or
``blk_pend_i.bps_phases`` is ``BPS_PHASES_64``, at least one clock without an issue separates two
issues, so at most one vector every second clock. Above 4 samples per symbol a vector needs more
than 16 new samples, so vectors follow the input rate.

Credits
-------

``S_min`` is the smallest r that a data vector other than the last can have. It is fixed at
record start from the record's step and, when ``blk_act_i.timing_closed`` is set in the clock of
``rec_start_i``, from ``C0 = blk_act_i.timing_clamp``, otherwise ``C0 = 0``:

``S_min = floor(max(step - C0, 0x0A00_0000) / 2**25)``

This is ``floor(8 * step)`` with the loop open (5 at 1.25 samples per symbol, 8 at 2, 32 at 8)
and 7 at 2 samples per symbol with the loop closed and a clamp other than 0. The loop never takes
a step below ``S_min * 2**25``, so ``r >= S_min`` holds whatever the loop does.

``s_min_valid_o`` is high from the clock after ``rec_start_i`` until the record's last flush
vector has been issued, which is 11 clocks before that vector leaves on ``vec_o``. The value on
``s_min_o`` holds until the next record start.

Every data vector returns its output credit with a one-clock pulse on ``ocred_ret_valid_o`` and
``ocred_ret_o = r - S_min`` as a 16-bit two's complement number. ``r >= S_min`` holds for every
data vector other than the last, so only the last data vector of a record can return a negative
amount (down to ``-S_min`` for an empty record). Ingest must add the value modulo 2**16, and the
sequencer's starting margin must cover at least one vector. Over a record the returns add up to
``N - V * S_min`` for V data vectors, so the pops of the output queue bring the credit back to
its starting value. Flush vectors return no credit.

Sample credits are returned at up to 16 per clock on ``samp_credit_ret_o``. The samples that an
issued vector retires join a pending count in the clock of the issue, and every clock takes
``min(pending, 16)`` from the count and shows it on ``samp_credit_ret_o`` in the next clock, so
the first credits of an issue appear together with its ``ocred_ret_valid_o`` pulse. After a
record's last vector the pending count drains to zero.

Commit markers
--------------

While ``commit_req_i`` is high, the first data vector issued whose record vector index is a
multiple of ``2**block_log2_i`` gets ``commit`` set. ``commit_launch_o`` pulses together with
that vector's ``ocred_ret_valid_o``, and ``commit_vidx_o`` gives the vector index from then on
until the next launch. One request places one marker. ``commit_req_i`` must be low for at least
one clock before the next request. No marker is placed on a flush vector, after the last data
vector of a record or while no record is running, and the controller applies such a commit
itself.

Timing
------

A vector is issued in one clock and appears on ``vec_o`` 12 clocks later. For a data vector,
``ocred_ret_valid_o`` (and ``commit_launch_o`` when it carries a marker) pulses in the clock
after the issue, 11 clocks before the vector appears. A group can complete the needs of a vector
at the earliest two clocks after it arrives on ``grp_i``, so a group on ``grp_i`` in clock g can
free sample credits that show on ``samp_credit_ret_o`` in clock g + 3 at the earliest.
``vec_o.valid`` is low between vectors. The spacing of vectors depends on the input timing, but
their contents do not.

Start, end and reset
--------------------

``rec_start_i`` clears the buffer, the NCO, the vector index and the state of the timing loop,
and loads the step and ``S_min``. The first
vector can be issued in the third clock after ``rec_start_i``, so its credit pulse comes no
earlier than the fourth. After the last flush vector has been issued the resampler waits for the
next ``rec_start_i``. Groups that arrive outside a record or after the input has ended are not
allowed.

``clear_i`` and ``rst_ni`` drop every vector in flight, the buffer contents, the pending sample
credits, any commit request in progress and the state of the timing loop, and set
``timing_step_o`` and ``timing_integ_o`` to 0. ``s_min_valid_o``, ``ocred_ret_valid_o``,
``samp_credit_ret_o``, ``commit_launch_o`` and ``vec_o.valid`` are low from the clock after
``clear_i``.

Closed timing loop
------------------

The loop consists of a Godard-type detector on the resampler output at 2 samples per symbol, a
second-order loop filter and the NCO. The detector forms a 2x2 matrix of timing tones from both
polarizations and takes the phase of its determinant. Polarization rotation multiplies the matrix
by unitary matrices, which only turn the determinant by a common phase, and differential group
delay shifts the tones of the two principal states in opposite directions, which cancel in the
product. Neither can null the determinant, whereas the sum of the self-polarization tones
vanishes at half a symbol of differential group delay.

All arithmetic is on integers with exact intermediate results. ``floor`` of a division by a power
of two is an arithmetic right shift.

Loop settings
~~~~~~~~~~~~~

Every data vector takes a copy of the timing fields (``timing_closed``, ``timing_kp_shift``,
``timing_ki_shift``, ``timing_clamp``): the vector with ``commit`` takes ``blk_pend_i``, the vector
with ``sor`` and without ``commit`` takes ``blk_act_i``, and every other data vector takes the
copy of the vector before it. The correction derived from vector n uses the copy of vector n.

Detector
~~~~~~~~

The detector uses every data vector of a record except the last one (the vector with ``eor``).
The last data vector and the flush vectors change no state of the loop, because a correction
derived from them could only apply after the record has ended.

#. Complex samples. For polarization p (0 X, 1 Y) and output sample j = 8n + s of data vector
   n, ``x_p(j) = samp[2p][s] + i * samp[2p+1][s]``. Samples with j < 0 are 0, so the three
   samples before the start of a record are 0.
#. Band-edge filters. Two fixed 4-tap filters select the spectrum around plus and minus half the
   symbol rate:

   * ``U_p(j) = x_p(j) + i * x_p(j-1) - x_p(j-2) - i * x_p(j-3)``
   * ``L_p(j) = x_p(j) - i * x_p(j-1) - x_p(j-2) + i * x_p(j-3)``

   Each part of U and L lies within plus or minus 8192.
#. Timing tones of vector n, for p, q in {X, Y}. The tone lies at the symbol rate, half the
   output sample rate, so the products are demodulated by the sign ``(-1)**s``:

   ``T_pq(n) = sum over s = 0 to 7 of (-1)**s * U_p(8n+s) * conj(L_q(8n+s))``

   Each part lies within plus or minus 2**30.
#. Smoothing. Each real and imaginary part of the four tones is averaged in vector time:

   ``G_pq(n) = G_pq(n-1) - floor(G_pq(n-1) / 16) + T_pq(n)``

   with ``G_pq = 0`` before vector 0 of the record. Each part fits 36 bits.
#. Normalization to 16 bits. ``norm16`` applied to a set of integers shifts all of them by the
   same amount, so that the largest two's complement width among them becomes 16. With b that
   largest width (the width of v is ``bitlen(v)`` + 1 for v >= 0 and ``bitlen(-v - 1)`` + 1 for
   v < 0), each value becomes ``floor(v / 2**(b - 16))`` when b > 16 and ``v * 2**(16 - b)``
   otherwise. A set of zeros stays zero, and a set of 0 and -1 becomes 0 and -32768. ``Gn`` is
   ``norm16`` of the eight parts of G.
#. Determinant: ``Dt(n) = Gn_xx * Gn_yy - Gn_xy * Gn_yx``, each part within plus or minus 2**32.
#. Phase: ``theta(n) = atan(norm16(Dt(n).re, Dt(n).im))``, with the arctangent below, a full turn
   being 2**16.
#. Error: ``E(n) = -theta(n) * 2**11``, minus half the phase of the determinant in units of
   2**-28 turn. The phase of the determinant in turns is close to the timing offset in output
   samples, and a positive error means that the samples are taken too early.

Arctangent
~~~~~~~~~~

The arctangent is shared with the frequency estimator (``vn_atan``). It takes x and y from -2**15
to 2**15 - 1 and returns a 16-bit two's complement phase ``atan(x, y)`` of the point x + iy,
where a full turn is 2**16. It is a CORDIC in vectoring mode with a 20-bit angle z:

#. When x = 0 and y = 0 the result is 0.
#. When x < 0, x and y are replaced by their bitwise complements ``-x - 1`` and ``-y - 1`` and z
   starts at ``2**19 + 8``. Otherwise z starts at 8. The complement moves the point by less than
   one unit, and the 8 makes the final truncation a rounding.
#. For i = 0 to 11 in turn: when y >= 0, ``x, y, z = x + floor(y / 2**i), y - floor(x / 2**i),
   z + A(i)``, otherwise ``x, y, z = x - floor(y / 2**i), y + floor(x / 2**i), z - A(i)``, with z
   kept modulo 2**20. Both updates use the x and y from before the step.
#. The result is ``floor(z / 16)`` as a 16-bit two's complement number.

``A(i) = rnd(2**20 * atan(2**-i) / (2 * pi))`` with ``rnd(v) = floor(v + 0.5)``:

.. list-table::
   :header-rows: 1

   * - i
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
     - 8
     - 9
     - 10
     - 11
   * - A(i)
     - 131072
     - 77376
     - 40884
     - 20753
     - 10417
     - 5213
     - 2607
     - 1304
     - 652
     - 326
     - 163
     - 81

x and y stay within 18-bit two's complement throughout.

Loop filter
~~~~~~~~~~~

With ``lim(v) = min(max(v, -C), C)``, where C is ``timing_clamp`` of the vector's copy, the
integrator I and the correction c of data vector n are:

* ``timing_closed`` set: ``I(n) = lim(I(n-1) + floor(E(n) / 2**ki))`` and ``c(n) = lim(floor(E(n)
  / 2**kp) + I(n))``, with kp = ``timing_kp_shift`` and ki = ``timing_ki_shift``.
* ``timing_closed`` clear: ``I(n) = 0`` and ``c(n) = 0``.

``I(-1) = 0`` at record start.

Step and NCO
~~~~~~~~~~~~

A correction derived from data vector n applies from the issue of vector n + 32 on (D = 32):

* ``s_n = step`` for n = 0 to 31,
* ``s_{n+32} = min(max(step + c(n), S_min * 2**25), 0x4000_0000)``.

While the loop is open ``s_n = step``, and the resampler behaves exactly as without a loop. The
lower limit keeps every retired count at or above ``S_min``. It is reached only after a commit
that raises the clamp above the value ``S_min`` was taken from, or closes a loop that was open at
record start (then ``S_min = floor(8 * step)`` and the step cannot fall below
``S_min * 2**25``). ``S_min`` itself never changes within a record.

The loop can follow a relative sample-clock offset of up to ``timing_clamp * 2**-28 / step``
(244 ppm at 2 samples per symbol with the largest clamp). Because a correction takes 32 vectors
to act, the proportional gain must stay well below 1/32 per vector, which at 2 samples per symbol
means ``timing_kp_shift`` of 10 or more.

A vector issued in clock t has its correction ready for the NCO in clock t + 31. That is the
first clock in which vector n + 31 can be issued and the NCO prepares the positions of vector
n + 32. The loop state therefore changes only in vector time, and the output remains a function
of the record and the settings alone.

Registers
~~~~~~~~~

``timing_step_o`` (TIMING_STEP) shows ``s_n`` of the data vector issued last, and ``step`` from
the clock after ``rec_start_i`` until the first issue. ``timing_integ_o`` (TIMING_INTEG) shows
``I(n)`` of the latest update, sign-extended to 32 bits. An update appears within 32 clocks of
the issue of its vector. Both are 0 after reset or ``clear_i``, and ``timing_integ_o`` is 0 from the
clock after ``rec_start_i``.
