Equalizer
---------

The equalizer has two stages. The 4x4 real MIMO filter (``vn_mimo``) takes the four real
tributaries from the resampler and absorbs per-tributary skew, gain and phase imbalance. Its
coefficients are the measurement that the host reads out. The 2x2 complex butterfly
(``vn_butterfly``) then demultiplexes the two polarizations and decimates from 2 samples per
symbol to 1. Both run at one vector per clock, and neither has a ready input.

Both filters keep their coefficients in registers of ``COEF_ACC_W`` (32) bits, the precision at
which the adaptation engine accumulates updates. The multipliers see only the rounded upper
``COEF_W`` (16) bits. The coefficients are loaded at a record start or a commit and change in
between only through the adaptation interface.

Notation
~~~~~~~~

Sample ``m`` of a record is sample ``m mod 8`` of vector ``floor(m / 8)``, where vector 0 carries
``side.sor``. Samples before sample 0 are zero. Samples after the last data vector are the zero
samples of the flush vectors.

Every rounding in this section is to nearest with ties away from zero. For an integer ``S`` and a
shift ``s``, ``rnd(S, s)`` is ``floor((S + 2**(s-1)) / 2**s)`` for ``S >= 0`` and
``-floor((-S + 2**(s-1)) / 2**s)`` for ``S < 0``. ``sat(v, w)`` clamps ``v`` to the range of a
``w``-bit two's complement number, ``-2**(w-1)`` to ``2**(w-1) - 1``. Every sum below is exact.

Coefficients
~~~~~~~~~~~~

A coefficient register ``a`` holds a signed 32-bit value in which 1.0 is ``2**30``. The value that
reaches the multiplier is

``c = sat(rnd(a, 16), 16)`` if the tap is active, and ``c = 0`` otherwise,

so that 1.0 is ``2**COEF_FRAC = 16384`` at the multiplier. A host coefficient ``h`` (16 bits) is
loaded as ``a = h * 2**16``, so the multiplier sees exactly ``h``.

A tap ``k`` of a filter with ``T`` taps and center ``C`` is active when ``|k - C| <= floor(T / 2)``.
The center is 7 for the MIMO and 15 for the butterfly. For the MIMO, ``T`` is the unit's own copy
of ``mimo_taps``. For the butterfly it is the copy of ``acq_bfly_taps`` when the copy of
``adapt_mode`` is 4 (automatic) and the butterfly's stage is 1 to 3, and the copy of ``bfly_taps``
otherwise. Every filter of a unit uses the same ``T``. The registers keep their values when a tap
is inactive, so a larger tap count brings the old outer taps back. An inactive tap takes no
increment.

The registers are loaded when a vector carrying ``side.sor`` or ``side.commit`` reaches the unit's
output, at the same time as the unit's copy of the block-class set. That output vector is the
first one computed with the new values. Between loads the registers change only through the
adaptation interface (below).

.. list-table:: Coefficient and tap-count loads
   :header-rows: 1
   :widths: 30 35 35

   * - Output vector carries
     - Coefficient registers
     - Tap count
   * - ``sor``, ``coef_init_i`` = ``COEF_KEEP``
     - Unchanged
     - From ``blk_act_i``
   * - ``sor``, ``coef_init_i`` = ``COEF_CENTER``
     - Center taps (below)
     - From ``blk_act_i``
   * - ``sor``, ``coef_init_i`` = ``COEF_HOST``
     - ``host_coef_i``
     - From ``blk_act_i``
   * - ``commit``, ``blk_pend_i.coef_load`` = 1
     - ``host_coef_i``
     - From ``blk_pend_i``
   * - ``commit``, ``blk_pend_i.coef_load`` = 0
     - Unchanged
     - From ``blk_pend_i``
   * - ``sor`` and ``commit``
     - As for ``sor``, then ``host_coef_i`` if ``blk_pend_i.coef_load`` = 1
     - From ``blk_pend_i``

The reserved ``coef_init_i`` value 3 acts as ``COEF_KEEP``. Center taps are 1.0 (``2**30``) on
tap 7 of the MIMO filters ``h[0]``, ``h[5]``, ``h[10]`` and ``h[15]`` and on tap 15 of the
butterfly filters ``h_xx`` and ``h_yy`` (real part), and zero everywhere else. When the copy of
``adapt_mode`` taken at the ``sor`` vector is 4, ``COEF_CENTER`` loads the butterfly with the
initial state ``acq_initial[0]`` (below) instead, which is the same for the reset value 0. Hardware
reset and ``clear_i`` set the registers to center taps and the tap counts to 15 and 31.

Acquisition stage and initial states
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The butterfly keeps the stage of the acquisition controller (see the adaptation section), because
its tap count depends on it. A vector carrying ``sor``, or ``commit`` with ``blk_pend_i.coef_load``
= 1 (an initializing commit), sets stage 1 when it reaches the unit's output. Later the stage
changes only through the controller's decisions, which arrive with the increments (see Adaptation
interface). The MIMO filter uses a decision only for its restart load.

A restart decision loads the MIMO with the first-stage image on ``cal_coef_i`` and the butterfly
with the initial state of the new attempt, whose code the decision carries. The image is center taps
unless stage 0 of the adaptation engine has calibrated the first stage. Every butterfly register is
zero except tap 15 of the four filters, which holds the values of the table (1.0 is ``2**30``, and
``c = 759,250,125 = 0x2D413CCD`` is ``rnd(2**30 / sqrt(2))``). Codes 5 to 7 act as 0.

.. list-table:: Initial butterfly states at tap 15 (real part, imaginary part)
   :header-rows: 1
   :widths: 20 20 15 15 15 15

   * - Code
     - Name
     - ``h_xx``
     - ``h_xy``
     - ``h_yx``
     - ``h_yy``
   * - 0
     - Identity
     - ``2**30``, 0
     - 0, 0
     - 0, 0
     - ``2**30``, 0
   * - 1
     - Rotation
     - c, 0
     - c, 0
     - -c, 0
     - c, 0
   * - 2
     - Circular
     - c, 0
     - 0, c
     - 0, c
     - c, 0
   * - 3
     - Rotation minus
     - c, 0
     - -c, 0
     - c, 0
     - c, 0
   * - 4
     - Circular minus
     - c, 0
     - 0, -c
     - 0, -c
     - c, 0

Each state is ``h_xx = a``, ``h_xy = b``, ``h_yx = -conj(b)``, ``h_yy = conj(a)``, which the
singularity guard's mirror leaves unchanged.

4x4 real MIMO
~~~~~~~~~~~~~

Let ``x_i[m]`` be input tributary ``i`` (0 XI, 1 XQ, 2 YI, 3 YQ), 13 bits, and
``c[f][k]`` the multiplier coefficient of filter ``f`` and tap ``k`` (0 to 14), where
``f = 4 * o + i`` connects input ``i`` to output ``o``. Output sample ``n`` of tributary ``o`` is

``S = sum over i = 0..3 and k = 0..14 of c[4o + i][k] * x_i[n - k + 7]``

``y_o[n] = sat(rnd(S, 13), 14)``

With a single center tap of 1.0 the output is twice the input, so every 13-bit input fits the
14-bit output. While the anti-alias filter holds set 0 the resampler keeps its output within -2560
to 2559, which lands within -5120 to 5118 and leaves a gain of 1.6 before the output saturates.

The filter needs 7 samples ahead of the output sample, so the look-ahead is 1 vector. When input
vector ``v`` arrives, output vector ``v - 1`` leaves, with the sideband of input vector ``v - 1``.

2x2 complex butterfly
~~~~~~~~~~~~~~~~~~~~~

The butterfly reads the MIMO output as two complex signals, ``X[m] = y_0[m] + j y_1[m]`` and
``Y[m] = y_2[m] + j y_3[m]``. Its four complex filters are ``h_xx``, ``h_xy``, ``h_yx`` and
``h_yy`` (host index 0 to 3), with taps ``k`` from 0 to 30 and multiplier coefficients ``c``
(real and imaginary part each rounded as above). Output symbol slot ``s`` (0 to 3) of vector
``v`` is the filter output at sample ``n = 8v + 2s``:

``SX = sum over k = 0..30 of c_xx[k] * X[n - k + 15] + c_xy[k] * Y[n - k + 15]``

``SY = sum over k = 0..30 of c_yx[k] * X[n - k + 15] + c_yy[k] * Y[n - k + 15]``

``X_out = sat(rnd(Re SX, 14), 14) + j sat(rnd(Im SX, 14), 14)``, and ``Y_out`` likewise from
``SY``.

Each complex product ``(c_re + j c_im)(d_re + j d_im)`` is formed with three multipliers,
``k1 = c_re (d_re + d_im)``, ``k2 = d_re (c_im - c_re)`` and ``k3 = d_im (c_re + c_im)``, as
``k1 - k3 + j (k1 + k2)``. The coefficient sums are registered when the coefficients change. The
sums are exact, so the result equals the plain complex product. With a single center tap of
1.0 the output equals the input.

The filter needs 15 samples ahead of the last output slot's sample, so the look-ahead is 2
vectors. When input vector ``v`` arrives, output vector ``v - 2`` leaves, with the sideband of
input vector ``v - 2``.

Record start, lead-in and flush
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

When a vector with ``side.sor`` arrives, the sample history and the sideband delay line are
cleared, so the record is filtered as if preceded by zeros. The vectors that leave at the arrival
of the ``sor`` vector and of the following ``a - 1`` vectors (``a`` is the look-ahead) are lead-in
slots. A lead-in slot has ``side.leadin`` = 1, every other sideband bit 0 and every sample 0.

A vector that arrives with ``side.leadin`` = 1 leaves at once as a lead-in slot of the same form.
It enters neither the sample history nor the sideband delay line. The butterfly therefore passes
on the MIMO's lead-in slot, and the last ``a`` vectors of the previous record (flush vectors)
stay in the delay line until the next ``sor`` clears them. Every unit still emits exactly one
vector for each vector it receives.

Flush vectors are filtered like data vectors, and the unit's flush output slots carry the filter
tail. Every data vector of the record leaves the unit, because the resampler appends more flush
vectors than the look-ahead of the equalizer. The first vector after hardware reset or
``clear_i`` is expected to carry ``sor``. Before it, every output slot is a lead-in slot.

Soft reset and hardware reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``rst_ni`` and ``clear_i`` drop every vector in flight, clear the sideband delay line to lead-in
slots and reset the coefficients and tap counts as stated above. ``vec_o.valid`` is 0 in the
clock after ``clear_i`` and stays 0 until a vector entered after the clear leaves.

Timing
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - Unit
     - Look-ahead (vectors)
     - Latency (clocks)
     - Multipliers
   * - ``vn_mimo``
     - 1
     - 8
     - 1,920 (13 x 16 bits)
   * - ``vn_butterfly``
     - 2
     - 10
     - 1,488 (16 x 15 and 17 x 14 bits)

The latency is counted from the clock in which a vector is on ``vec_i`` to the clock in which the
vector that leaves at its arrival is on ``vec_o``. A vector arriving in clock ``t`` therefore
produces an output in clock ``t + 8`` (MIMO) or ``t + 10`` (butterfly), whatever the gaps
between vectors.

Ports
~~~~~

Both units have the same ports. The data types differ.

.. list-table::
   :header-rows: 1
   :widths: 22 6 22 50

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
     - Asynchronous active-low reset.
   * - ``clear_i``
     - in
     - 1
     - Synchronous clear (soft reset).
   * - ``coef_init_i``
     - in
     - ``vn_coef_init_e``
     - Coefficient initialization of the running record, read at its ``sor`` vector.
   * - ``blk_act_i``, ``blk_pend_i``
     - in
     - ``vn_blk_cfg_t``
     - Active and pending block-class sets. Only ``mimo_taps`` or ``bfly_taps``,
       ``coef_load``, and for the butterfly ``adapt_mode``, ``acq_bfly_taps`` and
       ``acq_initial[0]``, are used.
   * - ``host_coef_i``
     - in
     - ``vn_mimo_coef_t``, ``vn_bfly_coef_t``
     - Host coefficients, read at a load.
   * - ``vec_i``
     - in
     - ``vn_vec_rs_t``, ``vn_vec_mimo_t``
     - Input vector, at most one per clock.
   * - ``vec_o``
     - out
     - ``vn_vec_mimo_t``, ``vn_vec_ceq_t``
     - Output vector, one for each input vector.

Adaptation interface
~~~~~~~~~~~~~~~~~~~~

The adaptation engine changes the coefficient registers through the ports below. Increments and
writes work in vector time like the loads, so the model can replay every change from the vector
index at which it took effect.

.. list-table::
   :header-rows: 1
   :widths: 22 6 22 50

   * - Port
     - Dir
     - Type
     - Function
   * - ``coef_inc_valid_i``
     - in
     - 1
     - Increment strobe. It must be asserted only in a clock with a valid ``vec_i``.
   * - ``coef_inc_i``
     - in
     - ``vn_mimo_acc_t``, ``vn_bfly_acc_t``
     - One increment for each coefficient register, read with the strobe.
   * - ``coef_wr_valid_i``
     - in
     - 1
     - Direct write of ``h_yx`` and ``h_yy`` (butterfly only). It must be asserted only in a clock
       with a valid ``vec_i``.
   * - ``coef_wr_i``
     - in
     - ``vn_bfly_acc_t``
     - Values for the direct write (butterfly only). Filters 0 and 1 are ignored.
   * - ``acq_valid_i``
     - in
     - 1
     - Controller decision strobe, with the increment strobe of the same update. It must be
       asserted only in a clock with a valid ``vec_i``.
   * - ``acq_i``
     - in
     - ``vn_acq_event_t``
     - Stage, attempt, restart flag and initial state code of the decision, read with the strobe.
       ``valid`` and ``vidx`` are ignored.
   * - ``cal_load_valid_i``
     - in
     - 1
     - First-stage load strobe (MIMO only). It must be asserted only in a clock with a valid
       ``vec_i``.
   * - ``cal_coef_i``
     - in
     - ``vn_mimo_acc_t``
     - First-stage image (MIMO only), read in the clock after a load strobe or a restart
       decision, in which it must not change.
   * - ``coef_o``
     - out
     - ``vn_mimo_acc_t``, ``vn_bfly_acc_t``
     - The coefficient registers.

An increment or write accepted with input vector ``v`` takes effect on the output vector that
leaves at that arrival (``v - a``), as a commit on that vector would. For that output vector the
unit applies, in this order:

1. the ``sor`` or commit load of the table above, which also sets stage 1 for ``sor`` and an
   initializing commit,
2. the decision, which sets the butterfly's stage to that of ``acq_i``. A restart also loads the
   registers as stated under Acquisition stage and initial states, and the vector then takes no
   write and no increment,
3. the first-stage load (MIMO only), which sets every register to ``cal_coef_i``, and the vector
   then takes no increment,
4. the direct write, which sets every tap of ``h_yx`` and ``h_yy`` to ``coef_wr_i``, active or not,
5. the increments. The register ``a`` of an active tap becomes ``sat(a + d, 32)`` with its
   increment ``d``.

A tap is active under the tap count of that output vector, after the load and the decision, so a
commit or a stage change on the same vector also decides which increments are dropped. In a
vector with a direct write the increments of ``h_yx`` and ``h_yy`` are dropped, and those of
``h_xx`` and ``h_xy`` apply as usual. The engine never sends a decision for the vector of a
``sor`` or an initializing commit. A strobe in a clock without a valid ``vec_i`` is ignored and
reported by an assertion. A vector that ``clear_i`` drops takes its increments and write with it.

``coef_o`` shows the registers after the latest accepted input vector from the second clock after
the clock in which that vector was on ``vec_i``.

The first stage is loaded by stage 0 of the adaptation engine at its skew load and after each of
its imbalance blocks, and at every restart, in each case on a vector boundary through the load
above. The loads replace all 16 filters, including taps outside the tap count, and the calibrated
image has non-zero taps only in the filters ``h[4i + i]``, ``h[4q + q]`` and ``h[4q + i]`` of each
polarization (I input i, Q input q). Between loads the first stage holds its registers when the
engine sends it no increments, which is the case while stage 0 runs, in stages 1 to 3 when
``cal_hold`` is set with ``cal_enable``, and whenever the host freezes it with
``adapt_mimo_frozen``. The freeze stops the increments only, so stage 0 and restarts still load
the first stage.
