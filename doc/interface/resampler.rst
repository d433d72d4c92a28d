Resampler and timing
--------------------

The resampler (``vn_resampler``) turns the sample groups from ingest into vectors of 8 samples per
tributary at 2 samples per symbol. Each tributary has its own input buffer of 256 samples. A
32-bit NCO steps through the record at ``rec_cfg_i.ratio`` input samples per output sample, and
32 cubic interpolators (8 outputs for each of the 4 tributaries) produce up to one output
vector per clock. The resampler is the first unit of the vector pipeline. It places the start, end,
error, commit and flush marks that every later unit carries along, and it returns the sample and
output credits that ingest issues against.

A timing loop tracks the sample clock of the record. At the start of a record it measures the
clock offset over a pull-in window, corrects the step with a provisional rate part-way through
that window and loads its integrator with the step that matches the whole window. From then on a
second-order loop holds the timing phase against a reference taken from that window.
Its detector works on the resampler's own output, and its corrections change the step of later
vectors in vector time (see Closed timing loop). With ``timing_closed`` cleared the step is the
record's ratio for the whole record.

Ports
~~~~~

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
     - Sample group from ingest, 0 to 16 samples per tributary with a count. The samples are
       13-bit two's complement.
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
     - Output vector with sideband. Its samples are 13-bit two's complement (``vn_rs_samp_t``).
   * - ``timing_step_o``
     - out
     - 32
     - Step of the data vector issued last (TIMING_STEP).
   * - ``timing_integ_o``
     - out
     - 32
     - Integrator of the timing loop after its latest update, two's complement (TIMING_INTEG).
   * - ``timing_rate_o``
     - out
     - 32
     - Rate estimate of the pull-in, two's complement (TIMING_RATE).
   * - ``tones_o``
     - out
     - ``vn_rs_tones_t``
     - Timing tones of every data vector, for the first-stage calibration (see Tones). Each of the
       ten entries has two 31-bit two's complement parts.

Input groups
~~~~~~~~~~~~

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
~~~~~~~~~~~~~~~~

The record's step is its ratio clamped to the supported range:

``step = min(max(rec_cfg_i.ratio, 0x0A00_0000), 0x4000_0000)``

It is an unsigned number with 28 fraction bits, from 0.625 (1.25 samples per symbol) to 4.0 (8
samples per symbol). Data vector n uses its own step ``s_n``, which is ``step`` while the timing
loop is open and is set by the loop otherwise. Output sample ``j = 8n + k`` (k = 0 to 7) sits at
input position

``p_j = P_n + k * s_n``, with ``P_{n+1} = P_n + 8 * s_n``

exactly, in units of 2**-28 samples, and the NCO accumulates without rounding. A record whose
copy of vector 0 has ``timing_closed`` set (see Closed timing loop) starts half a symbol in,
``P_0 = step``. Every other record starts with ``P_0 = 0``, and its output sample 0 sits on input
sample 0. Output sample j is valid when
``floor(p_j) < N``. With the loop open this is ``p_j = j * step``, and a record yields
``ceil(N / step)`` valid output samples (``ceil(N * 2**28 / ratio)``).

In hardware the NCO keeps only the fraction ``P_n mod 1`` and the buffer read pointer keeps the
integer part. The 8 positions of a vector are formed from that fraction plus ``k * s_n``. The
integer advance from one vector to the next, ``floor(P_{n+1}) - floor(P_n)``, lies between 5 and
32, and the fraction wraps correctly at both ends of the range (at step 4.0 it is constant).

Interpolator
~~~~~~~~~~~~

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

#. Output: ``y = sat13(R(h0, 5))``, where ``sat13`` saturates to -4096 to 4095.

For any 13-bit input the intermediates ``h2``, ``h1`` and ``h0`` fit 21-bit two's complement. At
m = 0 the output equals ``x[i]`` exactly. The kernel gains up to 1.25, so the output can leave the
input range. While the anti-alias filter holds set 0 the input is 12-bit, and the output lies
within -2560 to 2559, both ends being reached with full-scale inputs, so it never saturates. With a
low-pass set the input lies within -3456 to 3455 (see Anti-alias filter), and inputs near those
ends can saturate the output.

Vectors
~~~~~~~

Data vector n of a record (the record vector index, 0 for the first) holds output samples 8n to
8n + 7 in ``samp[k][0]`` to ``samp[k][7]``, 13 bits each, with the LSB of the input samples. The
record's data vectors run from vector 0 up to the last vector with at least one valid sample. A
record without a valid output sample has exactly one data vector, with ``nvalid`` = 0. Such a
record is an empty one (N = 0) or one that starts half a symbol in and has at most
``floor(step)`` samples.

.. list-table:: Sideband of the vectors of one record
   :header-rows: 1
   :widths: 30 70

   * - Vector
     - Sideband
   * - Vector 0
     - ``sor`` set.
   * - Last data vector
     - ``eor`` set, ``nvalid`` the number of valid samples (1 to 8, or 0 for a record without a
       valid output sample),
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
``floor(P_{n+1}) - 1``, except that vector 0 retires from index 0 whatever ``P_0``. The last data
vector retires every sample left, so the retired counts of a record add up to N. The retired count of vector n is written r below.

Issue rules
~~~~~~~~~~~

A data vector is issued only when the buffer holds every sample it reads and, unless the input
has ended, also the first sample of the next vector (index ``floor(P_{n+1})``). The end mark
therefore always falls on a vector that is issued after the input has ended, and the only data
vector with ``nvalid`` = 0 is that of a record without a valid output sample. The flush vectors follow the last data
vector directly.

At most one vector is issued per clock. While ``blk_act_i.bps_phases`` or
``blk_pend_i.bps_phases`` is ``BPS_PHASES_64``, at least one clock without an issue separates two
issues, so at most one vector every second clock. Above 4 samples per symbol a vector needs more
than 16 new samples, so vectors follow the input rate.

Credits
~~~~~~~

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
~~~~~~~~~~~~~~

While ``commit_req_i`` is high, the first data vector issued whose record vector index is a
multiple of ``2**block_log2_i`` gets ``commit`` set. ``commit_launch_o`` pulses together with
that vector's ``ocred_ret_valid_o``, and ``commit_vidx_o`` gives the vector index from then on
until the next launch. One request places one marker. ``commit_req_i`` must be low for at least
one clock before the next request. No marker is placed on a flush vector, after the last data
vector of a record or while no record is running, and the controller applies such a commit
itself.

Timing
~~~~~~

A vector is issued in one clock and appears on ``vec_o`` 12 clocks later. For a data vector,
``ocred_ret_valid_o`` (and ``commit_launch_o`` when it carries a marker) pulses in the clock
after the issue, 11 clocks before the vector appears. A group can complete the needs of a vector
at the earliest two clocks after it arrives on ``grp_i``, so a group on ``grp_i`` in clock g can
free sample credits that show on ``samp_credit_ret_o`` in clock g + 3 at the earliest.
``vec_o.valid`` is low between vectors. The spacing of vectors depends on the input timing, but
their contents do not.

Start, end and reset
~~~~~~~~~~~~~~~~~~~~

``rec_start_i`` clears the buffer, the NCO, the vector index and the state of the timing loop,
and loads the step and ``S_min``. The first
vector can be issued in the third clock after ``rec_start_i``, so its credit pulse comes no
earlier than the fourth. After the last flush vector has been issued the resampler waits for the
next ``rec_start_i``. Groups that arrive outside a record or after the input has ended are not
allowed.

``clear_i`` and ``rst_ni`` drop every vector in flight, the buffer contents, the pending sample
credits, any commit request in progress and the state of the timing loop, and set
``timing_step_o``, ``timing_integ_o`` and ``timing_rate_o`` to 0. ``s_min_valid_o``,
``ocred_ret_valid_o``, ``samp_credit_ret_o``, ``commit_launch_o``, ``vec_o.valid`` and
``tones_o.valid`` are low from the clock after ``clear_i``.

Closed timing loop
~~~~~~~~~~~~~~~~~~

The detector works on band-edge tones of each real tributary rather than of each polarization,
because the skew between the I and Q of a polarization can null a polarization's tone (at half a
symbol) but never the tone of a single tributary. The products of the tones form a symmetric 4x4
matrix per vector, of which the ten distinct entries are kept. A timing offset turns every entry by
the same phase, one turn per symbol, while a constant polarization rotation, differential group
delay or I-Q skew only fixes the pattern of magnitudes and phases across the entries.

Each record runs the loop in two phases. During the pull-in the entries of the first P data
vectors are summed in sub-blocks. The rotation between sub-blocks a lag apart gives the clock
offset as a rate, the sub-block sums turned back by that rate give a reference matrix for vector
0, and the integrator is loaded with the step that cancels the rate. From the handover vector on,
a second-order loop steers the phase of the smoothed matrix against the reference toward a
target. A record whose copy of vector 0 has ``timing_closed`` set starts half a symbol in, and a
provisional rate from its first sub-blocks corrects the step from vector v_p on, well before the
pull-in ends. The rate of the whole pull-in is the provisional rate plus a residual rate measured
after v_p. ``timing_hold`` then selects the target. In a held record the target stays at the
phase of the handover vector, so the timing stays where the pull-in left it. Otherwise the target
walks from that phase to ``timing_target``. A record whose loop is open at vector 0 starts on
input sample 0, and its rate is measured over the whole pull-in with nothing corrected before
the handover.

All arithmetic is on integers with exact intermediate results. ``floor`` of a division by a power
of two is an arithmetic right shift, and ``rnd(v) = floor(v + 0.5)``.

Loop settings
^^^^^^^^^^^^^

Every data vector takes a copy of the block-class fields: the vector with ``commit`` takes
``blk_pend_i``, the vector with ``sor`` and without ``commit`` takes ``blk_act_i``, and every
other data vector takes the copy of the vector before it. The loop fields follow the copy of
each vector. The other fields are taken from the copy of vector 0 and hold until the end of the
record, so a commit changes them only for the next record and never restarts the pull-in.

.. list-table::
   :header-rows: 1
   :widths: 30 12 14 44

   * - Field
     - Symbol
     - Taken
     - Use
   * - ``timing_closed``
     - none
     - each vector
     - Loop closed. Set in the copy of vector 0, the record starts half a symbol in and its
       pull-in corrects the step with a provisional rate.
   * - ``timing_kp_shift``, ``timing_ki_shift``
     - kp, ki
     - each vector
     - Proportional and integral shifts.
   * - ``timing_clamp``
     - C
     - each vector
     - Clamp of the integrator and the correction, in units of 2**-28.
   * - ``timing_pull_enable``
     - none
     - vector 0
     - With the bit cleared the rate is taken as 0, and the loop only tracks.
   * - ``timing_pull_sub_log2``
     - u
     - vector 0
     - Sub-block length of 2**u vectors.
   * - ``timing_pull_blocks``
     - B
     - vector 0
     - Sub-blocks in the pull-in, 2 to 12. The pull-in covers ``P = B * 2**u`` vectors.
   * - ``timing_pull_lag``
     - g
     - vector 0
     - Lag between the sub-blocks of a product, 1 to B - 1.
   * - ``timing_smooth_shift``
     - k
     - vector 0
     - Smoother of the tracking detector.
   * - ``timing_diagonal``
     - none
     - vector 0
     - Weights of the off-diagonal entries set to 0.
   * - ``timing_hold``
     - none
     - vector 0
     - With ``timing_closed`` also set in the copy of vector 0, a held record, whose target is
       held at the phase of the handover vector. Otherwise the target walks to ``timing_target``.
   * - ``timing_target``
     - none
     - vector 0
     - Final sampling phase after input sample 0, a full turn (one symbol) being 2**16. Values
       below 0x4000 act as 0x4000 and values above 0xC000 as 0xC000. Not used in a held record.
   * - ``timing_ramp_shift``
     - q
     - vector 0
     - Walk of the target, 2**-q turn per vector at most. 0 selects the derived value.

A commit is rejected (REJ_TIMING_PULL) when g is 0 or not below B, or B is above 12.

A held record holds the timing where its own pull-in found it. A record that keeps or loads
coefficients (``COEF_KEEP``, ``COEF_LOAD``) therefore does not return to the sampling phase at
which those coefficients were adapted, and no step to a stored tone reference is made at the
handover. Such records should clear ``timing_hold``, so that the target walks to
``timing_target``.

Tones
^^^^^

The detector uses every data vector of a record except the last one (the vector with ``eor``).
The last data vector and the flush vectors change no state of the loop, because a correction
derived from them could only apply after the record has ended.

For tributary k (0 XI, 1 XQ, 2 YI, 3 YQ) and output sample j = 8n + s of data vector n,
``x_k(j) = samp[k][s]``. Samples with j < 0 are 0, so the three samples before the start of a
record are 0. A band-edge filter selects the spectrum around plus half the symbol rate:

* ``a_k(j) = x_k(j) - x_k(j-2)``
* ``U_k(j) = a_k(j) + i * a_k(j-1)``

The tone entry e of vector n for the tributary pair (k, l) is

``T_e(n) = sum over s = 0 to 7 of (-1)**s * U_k(8n+s) * U_l(8n+s)``

with the pairs in this order:

.. list-table::
   :header-rows: 1

   * - e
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
   * - (k, l)
     - (0, 0)
     - (1, 1)
     - (2, 2)
     - (3, 3)
     - (0, 1)
     - (0, 2)
     - (0, 3)
     - (1, 2)
     - (1, 3)
     - (2, 3)
   * - ``w_e``
     - 1
     - 1
     - 1
     - 1
     - 2
     - 2
     - 2
     - 2
     - 2
     - 2

Note that U_l enters without a conjugate, because the tone of a real tributary at minus half the
symbol rate is the conjugate of U. With 13-bit samples ``|a_k(j)|`` is at most 8191, so each
part of ``T_e`` lies within plus or minus ``16 * 8191**2`` and fits 31-bit two's complement. The
weight ``w_e`` counts the elements of the matrix that entry e stands for. With
``timing_diagonal`` set, ``w_e`` is 0 for e = 4 to 9.

The tones are formed for every data vector, the last one included, and leave on ``tones_o`` 4
clocks after the vector leaves on ``vec_o``, with the vector's ``sor``, ``eor`` and ``commit``
marks. Stage 0 of the adaptation engine reads entries 0 to 3 (see First-stage calibration in the
adaptation section).

``norm16`` applied to a set of integers shifts all of them by the same amount, so that the largest
two's complement width among them becomes 16. With b that largest width (the width of v is
``bitlen(v)`` + 1 for v >= 0 and ``bitlen(-v - 1)`` + 1 for v < 0), each value becomes
``floor(v / 2**(b - 16))`` when b > 16 and ``v * 2**(16 - b)`` otherwise. A set of zeros stays
zero, and a set of 0 and -1 becomes 0 and -32768. Applied to complex entries, ``norm16`` takes
the real and imaginary parts of all of them as one set.

Pull-in
^^^^^^^

#. Sub-block sums. For b = 0 to B - 1, ``Z_b,e`` is the sum of ``T_e(n)`` over the vectors
   n = ``b * 2**u`` to ``(b + 1) * 2**u - 1``, and ``Zn_b`` is ``norm16`` of the ten entries of
   ``Z_b``. Every sub-block takes its own shift, so the sub-blocks weigh alike in what follows.
#. Provisional rate. In a record whose loop is open at vector 0, ``r_a = 0``, ``b_q = 0`` in the
   step below and every sub-block counts as lying before v_p, so no provisional correction acts,
   r is the lag sum over b = g to B - 1 and the handover predicts ``Pr = r * (h - 2**k)``. In a
   record closed at vector 0, with ``a = ceil(g / 2)``, once sub-block a is complete,
   ``La = sum over e of w_e * Zn_a,e * conj(Zn_0,e)``, ``rho_a = atan(norm16(La.re, La.im))``, or
   0 when ``timing_pull_enable`` is clear, and ``r_a = floor(rho_a * Qa / 2**u)``. ``rho_a`` is the
   rotation over ``a * 2**u`` vectors, and ``r_a`` is in units of 2**-32 turn per vector. The
   provisional rate corrects the step from vector ``v_p = (a + 1) * 2**u + 64`` on (see Handover).
#. Residual rate. In a record closed at vector 0, sub-block ``b_q = a + 1 + ceil(64 / 2**u)`` is the
   first that starts at or after v_p.
   ``L2 = sum over b = b_q + g to B - 1 of sum over e of w_e * Zn_b,e * conj(Zn_(b-g),e)``,
   ``rho2 = atan(norm16(L2.re, L2.im))``, or 0 when ``timing_pull_enable`` is clear, and
   ``r2 = floor(rho2 * Qg / 2**u)``. When ``b_q + g > B - 1`` the sum is empty and ``r2 = 0``.
   Each part of a lag sum fits 41-bit two's complement.
#. Rate. ``r = r_a + r2`` in units of 2**-32 turn per vector, which always fits 32-bit two's
   complement. The scale ``Qx = rnd(65536 / x)`` of a lag of x sub-blocks is taken from this table:

   .. list-table::
      :header-rows: 1

      * - x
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
        - 12
        - 13
        - 14
        - 15
      * - Qx
        - 65536
        - 32768
        - 21845
        - 16384
        - 13107
        - 10923
        - 9362
        - 8192
        - 7282
        - 6554
        - 5958
        - 5461
        - 5041
        - 4681
        - 4369

#. Reference. Because the provisional rate acts from vector v_p on, the entries turn by r per
   vector up to v_p and by r2 per vector after it. The centre of sub-block b lies
   ``c_b = b * 2**u + (2**u - 1) / 2`` vectors after vector 0, and its phase ``A_b`` is taken in
   units of 2**-33 turn:

   * ``A_b = (r * ((2b + 1) * 2**u - 1)) mod 2**33`` when ``(b + 1) * 2**u <= v_p``,
   * ``A_b = (2 * r_a * v_p + r2 * ((2b + 1) * 2**u - 1)) mod 2**33`` when ``b * 2**u >= v_p``,
   * otherwise the sub-block holds v_p inside it and is left out of Y (``W_b = 0``).

   Then ``K_b = floor((A_b + 2**22) / 2**23) mod 1024``, ``Q = floor(K_b / 256)`` and
   ``m = K_b mod 256``. With ``Cm = C(m)`` and ``Sm = S(m)`` from the frequency unit's table
   (``FOE_COS`` and ``FOE_SIN`` of ``vn_carrier_tab_pkg``), the turn ``W_b``, about
   ``16384 * exp(-2j * pi * K_b / 1024)``, is exactly:

   .. list-table::
      :header-rows: 1
      :widths: 20 40 40

      * - Q
        - ``W_b.re``
        - ``W_b.im``
      * - 0
        - ``Cm``
        - ``-Sm``
      * - 1
        - ``-Sm``
        - ``-Cm``
      * - 2
        - ``-Cm``
        - ``Sm``
      * - 3
        - ``Sm``
        - ``Cm``

   ``Y_e = sum over b = 0 to B - 1 of Zn_b,e * W_b`` (each part within plus or minus 2**34), and
   the reference ``R`` is ``norm16`` of the ten entries of ``Y``.

Handover
^^^^^^^^

The handover vector is ``h = P + 63``. The reference needs about 35 clocks after the last vector
of the pull-in, and the 64 vectors in between cover them when vectors arrive every clock. Before
vector h, ``I(n) = 0``. The correction before vector h is the provisional one:

* ``c(n) = 0`` for ``n < v_p - 32``,
* ``c(n) = lim(floor(-r_a * step / 2**34))`` for ``v_p - 32 <= n < h`` when ``timing_closed`` is
  set in the copy of vector n, and 0 when it is clear,

with ``step`` the record's step and ``lim`` as in the loop filter below. This is minus a quarter of
the provisional rate times the step, and it reaches the NCO from vector v_p on.

At vector h:

* ``now(h)`` is the tracking phase below.
* ``Pr = r_a * min(h - 2**k, v_p) + r2 * (h - 2**k)`` is the phase predicted for the smoothed
  matrix, in units of 2**-32 turn, and ``p = floor(Pr / 2**16)``. Note that ``h - 2**k`` can be
  negative.
* The target takes the whole turns of the prediction and the fraction of the measurement,
  ``G(h) = (p + wrap16(now(h) - p)) * 2**16``, in units of 2**-32 turn, where
  ``wrap16(v) = ((v + 2**15) mod 2**16) - 2**15``.
* With ``timing_closed`` set in the copy of vector h, ``I(h) = lim(floor(-r * step / 2**34))`` and
  ``c(h) = I(h)``, with the total rate r. With ``timing_closed`` clear both are 0.

p and the whole turns ``p + wrap16(now(h) - p)`` are 24-bit two's complement numbers, and G and
``F - G`` are 40-bit ones, each kept modulo its width. None of them wraps unless ``2**k > h``.
In a held record the error depends on ``now(h)`` alone, so the prediction has no effect.

Tracking
^^^^^^^^

#. Smoothing. Each part of the ten entries is averaged in vector time:
   ``M_e(n) = M_e(n-1) - floor(M_e(n-1) / 2**k) + T_e(n)``, with ``M = 0`` before vector 0 of the
   record. The smoother runs from vector 0 on and each part fits 46 bits. ``Mn(n)`` is
   ``norm16`` of the ten entries of ``M(n)``.
#. Phase. For n >= h, ``V(n) = sum over e of w_e * Mn_e(n-1) * conj(R_e)`` and
   ``now(n) = atan(norm16(V(n).re, V(n).im))``. Note that vector n is measured on the smoothed
   matrix before its own tones enter it.
#. Target. G holds ``G(h)`` up to vector h + 15, and for n >= h + 16 it walks to its end W,
   ``G(n) = G(n-1) + min(max(W - G(n-1), -2**(32-q)), 2**(32-q))`` when ``|E(n-1)| < 2**25``,
   and ``G(n) = G(n-1)`` otherwise, so the walk waits while the loop lags it by an eighth of a
   turn or more. In a held record
   ``W = min(max(G(h), -3 * 2**29), 3 * 2**29)``, so the target stays at ``G(h)`` unless the
   handover found the timing more than three eighths of a symbol from the start. In every other
   record W is F, the phase of a sampling point ``t / 2**16`` symbol after input sample 0,
   measured against a reference taken from the start of the record, where
   ``t = min(max(timing_target, 0x4000), 0xC000)`` keeps the point a quarter of a symbol from
   either end: ``F = t * 2**16 - 2**31`` in a record closed at vector 0, which starts half a
   symbol in, and ``F = t * 2**16`` in one that starts on input sample 0. W is a 40-bit two's
   complement number. When ``timing_ramp_shift`` is 0, q is the smallest integer
   from 1 to 31 with ``C0 * 2**q >= 2 * step``, or 31 when there is none, where C0 is the clamp
   of the copy of vector 0. This walks the target by an eighth of the drift that the clamp can
   take out.
#. Error. ``E(n) = wrap16(floor(G(n) / 2**16) - now(n)) * 2**12`` for n >= h + 16, in units of
   2**-28, and ``E(n) = 0`` for h < n < h + 16. A positive error means that the samples are taken
   too early. The 15 vectors without an error leave the clocks that the target of the handover
   needs, because it is formed from the phase of vector h.

Arctangent
^^^^^^^^^^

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
^^^^^^^^^^^

With ``lim(v) = min(max(v, -C), C)``, where C is ``timing_clamp`` of the vector's copy, the
integrator I and the correction c of data vector n > h are:

* ``timing_closed`` set: ``I(n) = lim(I(n-1) + floor(E(n) / 2**ki))`` and ``c(n) = lim(floor(E(n)
  / 2**kp) + I(n))``.
* ``timing_closed`` clear: ``I(n) = 0`` and ``c(n) = 0``.

A commit that closes the loop after the handover starts from ``I = 0`` and tracks the target
as it stands, held or where its walk has taken it.

Step and NCO
^^^^^^^^^^^^

A correction derived from data vector n applies from the issue of vector n + 32 on (D = 32):

* ``s_n = step`` for n = 0 to 31,
* ``s_{n+32} = min(max(step + c(n), S_min * 2**25), 0x4000_0000)``.

While the loop is open, and in a record of at most v_p data vectors, ``s_n = step``. An open
record is then resampled exactly as without a loop. The lower limit keeps every retired count at or
above ``S_min``. It is reached only after a commit that raises the clamp above the value
``S_min`` was taken from, or closes a loop that was open at record start (then ``S_min =
floor(8 * step)`` and the step cannot fall below ``S_min * 2**25``). ``S_min`` itself never
changes within a record.

A vector issued in clock t has its correction ready for the NCO in clock t + 31. That is the
first clock in which vector n + 31 can be issued and the NCO prepares the positions of vector
n + 32. The loop state therefore changes only in vector time, and the output remains a function
of the record and the settings alone.

Range
^^^^^

The loop follows a relative sample-clock offset of up to ``C * 2**-28 / step`` (244 ppm at 2
samples per symbol with the largest clamp). Because a correction takes 32 vectors to act, the
proportional gain must stay well below 1/32 per vector, which at 2 samples per symbol means
``timing_kp_shift`` of 10 or more. The smoother adds about 2**k vectors to that delay. With k = 6
and ``timing_kp_shift`` = 10, a ``timing_ki_shift`` of 16 leaves the loop poorly damped, and the
step swings by 150 to 190 ppm rms around offsets of 50 and -120 ppm. On the same QPSK records at
2 samples per symbol the step stays within 21 to 45 ppm rms with 18, and within 15 to 23 ppm rms
with 20. While the target walks, the step also carries the walk, up to ``2**-q * step / 4``.
Where the clamp leaves less than that beside the offset, the loop falls behind the walk until the
walk waits for it, so the walk slows to the pace the loop can follow and the timing stays between
``G(h)`` and W.

A vector spans four symbols, so a relative offset d turns the entries by ``4 * d`` turn per
vector. The provisional rate is read without ambiguity while ``|rho_a|`` stays below half a turn,
which holds for offsets up to ``1 / (8 * a * 2**u)`` (977 ppm with the reset values), and the
residual rate while the error of the provisional one stays below ``1 / (8 * g * 2**u)`` (488 ppm),
twice the tracking range. A tone of any strength keeps its resolution through the arithmetic,
because every sum is normalized before it is multiplied, so the weakest usable tone is set by
noise.

In a record closed at vector 0 the step is not corrected before vector v_p, so at a relative
offset d the timing drifts by ``-4 * d * v_p`` symbols against the start of the record. From v_p
the provisional correction takes out its estimate d_a of the offset, and up to vector h + 32,
where the handover's correction reaches the NCO, the timing drifts by a further
``-4 * (d - d_a) * (h + 32 - v_p)`` symbols. The loop of a held record then holds the timing at
the phase measured at the handover. That phase is taken on the smoothed matrix, about 2**k
vectors behind vector h, and the loop takes out the drift of the vectors after it together with
the error of the integrator's start value.

The record starts half a symbol in, so the count invariant (symbols out equal the samples in
divided by the record's true ratio, within one) holds on a held record of any length while

``|4 * d * v_p + 4 * (d - d_a) * (h + 32 - v_p)| < 1/2``

with margin for the jitter of the loop and its overshoot after the handover. With the reset values
(v_p = 256, h = 831) at 2 samples per symbol and the largest clamp, the drift up to v_p stays below
0.25 symbol at both ends of the tracking range (plus and minus 244 ppm), which leaves 103 ppm for
the error of the provisional rate, or 113 ppm at plus and minus 220 ppm. At 1.25 samples per symbol
the range is 390 ppm, the drift up to v_p reaches 0.40 symbol and only 41 ppm is left. Within that
bound the count holds at both ends of the range on every record, down to a single data vector.
When the provisional rate is further off and the drift passes three eighths of a symbol, the
target walks back to three eighths at up to ``2**-q`` turn per vector. The count then holds from the
point where the walk has brought the timing back within half a symbol of the start, so a record
that ends before it can miss the count. The walk needs the whole turns of ``G(h)``, taken from the
prediction, which is right while ``Pr`` lies within half a turn of the phase measured at the
handover. The error of the provisional rate, a single product of sub-blocks a and 0, was
measured in the model alone (verification plan, Symbol count of the model's timing loop). The twin's runs of the held timing on acquisition draws are
described in the verification plan (Held timing and the attempt budget).

A record closed at vector 0 with ``timing_hold`` clear reaches the handover in the same way, and
its target then walks from ``G(h)`` to F at up to ``2**-q`` turn per vector. The count holds while
the timing lies between 0 and 1 symbol after input sample 0. Within the bound above, ``G(h)`` lies
within half a turn of the start and F within a quarter, so the walk between them keeps the timing
in that interval, and the wait keeps the loop within an eighth of a turn of the walk. This too
needs the whole turns of ``G(h)``. Once the walk has ended, the loop holds the sampling point
``t / 2**16`` symbol after input sample 0 up to three errors. The reference carries the error of
the rate times the distance of each sub-block from vector 0, the detector follows the timing
only approximately across the symbol and through the interpolator, and the loop swings about its
target. The quarter of a symbol that the limits on t keep from either end is for these errors, so
the count holds on a record of any length whatever ``timing_target`` is. A held record needs less,
because it holds the phase it measured and carries neither of the first two errors. The
verification plan (Symbol count of the model's timing loop) gives the errors measured in the
model.

A record whose loop is open at vector 0 starts on input sample 0. While the loop stays open, its
count is that of the programmed ratio (Sample positions), and a commit that closes the loop
later in the record comes with no bound on the count.

Registers
^^^^^^^^^

``timing_step_o`` (TIMING_STEP) shows ``s_n`` of the data vector issued last, and ``step`` from the
clock after ``rec_start_i`` until the first issue. ``timing_integ_o`` (TIMING_INTEG) shows ``I(n)``
of the latest update, sign-extended to 32 bits. An update appears within 32 clocks of the issue of
its vector. ``timing_rate_o`` (TIMING_RATE) shows the total rate ``r = r_a + r2``, two's
complement, from no later than 40 clocks after the issue of vector P - 1 until the next record
start. The pull-in runs and forms r whether the loop is closed or open. All three are 0 after reset or ``clear_i``, and ``timing_integ_o`` and
``timing_rate_o`` are 0 from the clock after ``rec_start_i``.
