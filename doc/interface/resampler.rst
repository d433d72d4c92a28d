Resampler and timing
====================

The resampler (``vn_resampler``) turns the sample groups from ingest into vectors of 8 samples per
tributary at 2 samples per symbol. Each tributary has its own input buffer of 256 samples. A
32-bit NCO steps through the record at ``rec_cfg_i.ratio`` input samples per output sample, and
32 cubic interpolators (8 outputs for each of the 4 tributaries) produce up to one output
vector per clock. The resampler is the first unit of the vector pipeline. It places the start, end,
error, commit and flush marks that every later unit carries along, and it returns the sample and
output credits that ingest issues against.

The timing loop is open in this build. The step is ``rec_cfg_i.ratio`` for the whole record, and
the timing fields of the block-class set are not used.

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
     - Active and pending block-class sets. Only ``bps_phases`` is used (issue rate).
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

The step is the record's ratio clamped to the supported range:

``step = min(max(rec_cfg_i.ratio, 0x0A00_0000), 0x4000_0000)``

It is an unsigned number with 28 fraction bits, from 0.625 (1.25 samples per symbol) to 4.0 (8
samples per symbol). Output sample j of the record (j = 0, 1, 2, ...) sits at input position

``p_j = j * step``

exactly, in units of 2**-28 samples. The start phase is zero, so output sample 0 sits on input
sample 0. The NCO accumulates the step without rounding, so p_j never drifts from this product.
Output sample j is valid when ``floor(p_j) < N``, so a record yields ``ceil(N / step)``
valid output samples (``ceil(N * 2**28 / ratio)``).

In hardware the NCO keeps only the fraction ``p_j mod 1`` and the buffer read pointer keeps the
integer part. Within a vector the 8 positions are formed from the fraction of the vector's first
position plus the constants ``k * step`` (k = 1 to 8), computed at record start. The integer
advance from one vector to the next, ``floor(p_{8n+8}) - floor(p_{8n})``, lies between 5 and 32,
and the fraction wraps correctly at both ends of the range (at step 4.0 it is constant).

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

The samples that data vector n retires are those with an index from ``floor(p_{8n})`` up to
``floor(p_{8n+8}) - 1``. The last data vector retires every sample left, so the retired counts of
a record add up to N. The retired count of vector n is written r below.

Issue rules
-----------

A data vector is issued only when the buffer holds every sample it reads and, unless the input
has ended, also the first sample of the next vector (index ``floor(p_{8n+8})``). The end mark
therefore always falls on a vector that is issued after the input has ended, and the empty-record
vector is the only data vector with ``nvalid`` = 0. The flush vectors follow the last data
vector directly.

At most one vector is issued per clock. While ``blk_act_i.bps_phases`` or
``blk_pend_i.bps_phases`` is ``BPS_PHASES_64``, at least one clock without an issue separates two
issues, so at most one vector every second clock. Above 4 samples per symbol a vector needs more
than 16 new samples, so vectors follow the input rate.

Credits
-------

``S_min`` is the smallest r that a data vector other than the last can have:

``S_min = floor(8 * step)`` (5 at 1.25 samples per symbol, 8 at 2, 32 at 8)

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

``rec_start_i`` clears the buffer, the NCO and the vector index, and loads the step. The first
vector can be issued in the third clock after ``rec_start_i``, so its credit pulse comes no
earlier than the fourth. After the last flush vector has been issued the resampler waits for the
next ``rec_start_i``. Groups that arrive outside a record or after the input has ended are not
allowed.

``clear_i`` and ``rst_ni`` drop every vector in flight, the buffer contents, the pending sample
credits and any commit request in progress. ``s_min_valid_o``, ``ocred_ret_valid_o``,
``samp_credit_ret_o``, ``commit_launch_o`` and ``vec_o.valid`` are low from the clock after
``clear_i``.

Closed timing loop
------------------

The closed loop is planned as follows and is not built.

The detector is of the Godard type and works on the resampler output at 2 samples per symbol. Each
polarization is taken as a complex signal (XI + jXQ, YI + jYQ). Two fixed band-edge filters per
polarization select the spectrum around plus and minus half the symbol rate, and for every pair
of polarizations p and q the detector accumulates over each vector the timing tone ``M_pq``, the
sum of the upper band-edge output of p times the conjugate of the lower band-edge output of q.
The four tones form a 2x2 matrix M. The timing error is the phase of ``det(M) = M_xx * M_yy -
M_xy * M_yx`` divided by two. Polarization rotation multiplies M by unitary matrices, which only
rotate the determinant by a common phase, and differential group delay shifts the phases of the
two principal states in opposite directions, which cancel in the product. Neither can null the
determinant, whereas the sum of the self-polarization tones vanishes at half a symbol of
differential group delay.

The loop filter is second order. The error is shifted by ``timing_kp_shift`` for the proportional
path and by ``timing_ki_shift`` into an integrator, and their sum is clamped to plus or minus
``timing_clamp`` (in units of 2**-28 samples) before it is added to the step. The step also stays
within 0.625 to 4.0. With the loop closed ``S_min = floor(8 * (step - timing_clamp))``, using the
clamp of the active set at record start, and the loop never takes the step below ``S_min / 8``.

A correction derived from data vector n applies from the issue of vector n + 32 on. Vectors
are issued at most one per clock, and the path from issue through the output pipeline, the
detector and the loop filter is shorter than 32 clocks. The correction is therefore always ready
in time, and the output remains a function of the record and the settings alone. Flush vectors and
the invalid samples of the last vector are ignored by the detector. The timing fields are loaded
from ``blk_act_i`` at the start of a record and from ``blk_pend_i`` at a commit vector, in the
same way as in the other units.
