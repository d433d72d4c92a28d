Frequency derotation and phase search
-------------------------------------

Carrier recovery takes the butterfly output (one 14-bit complex symbol per polarization and slot,
four slots per vector) through two units. The frequency unit (``vn_foe``) removes a frequency
offset with a parallel four-phase NCO, whose word it estimates from the butterfly output and then
tracks from the phase search. The phase search (``vn_bps``) then finds the carrier phase
of every symbol by blind phase search over B test phases and a window of W symbols, unwraps it,
and derotates the symbol. The symbols leave as 16-bit values with their phase and a cycle-slip
flag.

Both units follow the vector rules of the core. History advances only on valid vectors, every
input vector yields exactly one output vector, and the sideband leaves with the data it belongs to.
Constellation points lie at odd multiples of the level unit A per dimension in the input domain of
both units and in the output of the phase search (A = 2048 for QPSK, 916 for 16-QAM, 447 for
64-QAM).

Notation
~~~~~~~~

All arithmetic is on integers with exact intermediate results.

* ``RU(v, s) = floor((v + 2**(s-1)) / 2**s)`` rounds to nearest with ties toward plus infinity.
* ``RA(v, s)`` rounds ``v / 2**s`` to nearest with ties away from zero.
* ``satN(v)`` saturates to the N-bit two's complement range.
* ``rnd(v)`` for a table constant is ``floor(v + 0.5)``. Every table constant is non-negative, and
  the generator checks that no constant lies within 1e-6 of a rounding tie, so any double-precision
  evaluation gives the same tables.

Frequency derotation
~~~~~~~~~~~~~~~~~~~~

Ports
^^^^^

.. list-table::
   :header-rows: 1
   :widths: 20 6 18 56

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
     - Synchronous clear. Drops every vector in flight and resets the NCO, the frequency state and
       the settings copy.
   * - ``rec_cfg_i``
     - in
     - ``vn_rec_cfg_t``
     - Record-class settings. Only ``modulation`` is used, and it must be stable for the record.
   * - ``blk_act_i``, ``blk_pend_i``
     - in
     - ``vn_blk_cfg_t``
     - Active and pending block-class sets. Only ``coef_load`` and the ``foe_`` fields are used.
   * - ``acq_event_i``
     - in
     - ``vn_acq_event_t``
     - Stage change or restart of the acquisition controller, with the vector index from which it
       applies.
   * - ``vec_i``
     - in
     - ``vn_vec_ceq_t``
     - Butterfly output vector.
   * - ``bps_vec_i``
     - in
     - ``vn_vec_bps_t``
     - Phase-search output. Only ``valid``, the sideband and ``phase`` are used.
   * - ``vec_o``
     - out
     - ``vn_vec_ceq_t``
     - Derotated vector, with the sideband of ``vec_i`` unchanged.
   * - ``phase_o``
     - out
     - 4 x 16
     - Derotation phase of each slot, ``floor(phi(n, s) / 2**16)`` (a full turn is 2**16),
       common to both polarizations and aligned with ``vec_o``.
   * - ``foe_est_o``
     - out
     - 32
     - Frequency word f of the vector that entered last (FOE_EST).
   * - ``foe_coarse_o``
     - out
     - 32
     - Coarse register C (FOE_COARSE).

Derotation
^^^^^^^^^^

The frequency word f is a signed 32-bit number, in units of 2**-32 turn per symbol. Every vector
is derotated with its own word f(v), which is fixed when the vector enters the unit by the rules of
the following subsections.

The NCO phase ``theta`` (32 bits, a full turn is 2**32) is 0 for the vector that carries ``sor``.
Every valid vector then adds ``4 * f``, using the f of that vector, modulo 2**32. Slot s (0 to 3)
of vector n is derotated by

``phi(n, s) = (theta(n) + s * f(n)) mod 2**32``

The phase is reduced to a 10-bit table index ``k = floor((phi + 2**21) / 2**22) mod 1024``, with
quadrant ``Q = floor(k / 256)`` and fine index ``j = k mod 256``. The table holds
``C(j) = rnd(16384 * cos(2 * pi * j / 1024))`` and ``S(j) = rnd(16384 * sin(2 * pi * j / 1024))``
for j = 0 to 255.

For each polarization the symbol ``x`` of the slot is first turned by the quadrant, exactly:

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Q
     - ``u.re``
     - ``u.im``
   * - 0
     - ``x.re``
     - ``x.im``
   * - 1
     - ``x.im``
     - ``-x.re``
   * - 2
     - ``-x.re``
     - ``-x.im``
   * - 3
     - ``-x.im``
     - ``x.re``

and then

* ``y.re = sat14(RA(u.re * C(j) + u.im * S(j), 14))``
* ``y.im = sat14(RA(u.im * C(j) - u.re * S(j), 14))``

so ``y = x * exp(-j * 2 * pi * phi / 2**32)`` to within the table resolution. Saturation is
reached only by inputs near the corners of the 14-bit range. Both polarizations use the same
phase. Lead-in and flush vectors are derotated like any other and advance the NCO.

Every input vector appears on ``vec_o`` exactly 7 clocks after it is on ``vec_i``.

Settings and vector index
^^^^^^^^^^^^^^^^^^^^^^^^^

Each vector takes a copy of the settings as it enters: ``blk_pend_i`` when it carries ``commit``,
``blk_act_i`` when it carries ``sor`` without ``commit``, and otherwise the copy of the vector
before it. Every rule below reads the copy of the vector it concerns. The fields are:

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Field
     - Use
   * - ``foe_mode``
     - 0 open (the word holds its start value), 1 staged (the unit follows the controller's stage),
       2 coarse estimate always, 3 fine tracking always.
   * - ``foe_freq``
     - Start word of the NCO.
   * - ``foe_block_log2``
     - Block length ``N = 2**k`` in vectors, with ``k = max(foe_block_log2, 4)``. Values 0 to 3 act
       as 4.
   * - ``foe_track_shift``
     - Gain shift t of fine tracking.
   * - ``foe_alias_margin``
     - Alias margin M, unsigned, in units of 2**-32 turn per symbol.

Vectors carry the record vector index v of the adaptation section (0 for the vector with ``sor``,
flush vectors continuing the count). Lead-in vectors have no index and take part in no estimate.
A record must start with its ``sor`` vector after a reset or clear. Vector b is a block end when
``b mod N = N - 1``, with the N of its copy.

Stage, epoch and start word
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The unit keeps the stage and attempt of the acquisition controller, an epoch, the start word St
and the coarse register C. An epoch is a run of vectors in which the rules for the word do not
change. Its first vector has the index e0. When a vector v enters, the following steps are taken
in order.

#. Reload. The vector is a reload vector when it carries ``sor``, or ``commit`` with
   ``blk_pend_i.coef_load`` = 1 (an initializing commit), or ``commit`` with a new copy whose
   ``foe_mode`` is not 1. A reload vector sets ``f``, St and C to the ``foe_freq`` of its copy and
   starts an epoch. ``sor`` and an initializing commit also set the stage to 1 and the attempt to
   0. A commit that is not a reload (``coef_load`` = 0 in mode 1) changes only the copy, so an
   acquisition in progress continues through it.
#. Event. A controller event whose vector index is v sets the stage and attempt to those of the
   event. In mode 1 it also starts an epoch, and a restart sets f, St and C to the start word of
   the next attempt (Restart, below). In the other modes an event changes nothing else. An event
   is dropped when its vector carries ``sor`` or lies less than 96 vectors after an initializing
   commit (index c, with ``c <= v < c + 96``), because the controller voids the updates that such
   a commit overtakes.
#. Block results. A result computed at block end b is applied to vector ``v = b + D_foe`` when v
   lies in the epoch of b. A coarse result sets f and C to its word, a tracking result adds its
   step to f modulo 2**32. Results for vectors in a later epoch are dropped.

``D_foe`` is 48. Otherwise ``f(v) = f(v-1)``. The kind of a vector follows from its copy and the
stage after these steps:

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - ``foe_mode``
     - Coarse estimate
     - Fine tracking
   * - 0
     - never
     - never
   * - 1
     - stage 3
     - stage 4
   * - 2
     - always
     - never
   * - 3
     - never
     - always

In mode 1 the word therefore holds St through stages 0 to 2, takes the coarse estimate in stage 3
and is tracked in stage 4. Modes 2 and 3 serve the forced adaptation modes, in which the controller
sends no events. In every mode a record starts from ``foe_freq``.

Coarse estimate
^^^^^^^^^^^^^^^

A fourth-power estimator works on the unit's input (the butterfly output, before derotation) and
combines both polarizations.

#. Kept slots. A slot of vector v is kept when the vector has an index and is not a flush vector,
   the slot is valid (``2s < nvalid``) and its energy ``e = x.re**2 + x.im**2`` lies on a ring
   whose points all sit on the diagonals. Such rings form QPSK constellations. The limits lie
   halfway between neighbouring ring energies, with the level unit A of the modulation:

   .. list-table::
      :header-rows: 1
      :widths: 20 40 40

      * - Modulation
        - Kept rings
        - Kept when
      * - QPSK
        - every symbol
        - always
      * - 16-QAM
        - ``2 A**2``, ``18 A**2``
        - e < 5,034,336 or e >= 11,746,784
      * - 64-QAM
        - ``2 A**2``, ``18 A**2``, ``98 A**2``
        - e < 1,198,854, or 2,797,326 <= e < 4,395,798, or e >= 17,183,574

   The limits are ``6 A**2`` and ``14 A**2`` for 16-QAM and ``6 A**2``, ``14 A**2``,
   ``22 A**2`` and ``86 A**2`` for 64-QAM. The ring at ``50 A**2`` of 64-QAM also holds points
   off the diagonals and is not kept.
#. Pairs. Within a polarization, symbol t is slot s of vector v, and symbol t - 1 is slot s - 1
   of the same vector or, for s = 0, slot 3 of the vector before it. A kept symbol t whose symbol
   t - 1 is also kept forms a pair. Slot 0 of a vector with ``sor`` forms no pair.
#. Fourth power of each pair, at a fixed scale and with complex squares
   ``(a + ib)**2 = a**2 - b**2 + 2iab``:

   * ``z1 = x(t) * conj(x(t-1))``, exact
   * ``w1 = sat16(RU(z1, 11))`` for each part
   * ``w2 = sat18(RU(w1**2, 13))`` for each part
   * ``w4 = RU(w2**2, 13)`` for each part, which fits 24 bits

   A slot that forms no pair gives ``w4 = 0``. The scale is the same for every pair, so a pair
   counts with the fourth power of its amplitude and the outer rings dominate. A per-pair
   normalization would weight each pair by an amount that depends on its angle and bias the
   estimate. Saturation is reached only by symbols well outside the constellation.
#. Vector sum. ``S(v)`` is the sum of ``w4`` over both polarizations and the four slots, exact.
#. Accumulation. The coarse sum ``R`` is set to 0 at the start of every epoch. Each vector v of
   the coarse kind adds ``S(v)`` to R, each part saturating to 48 bits. The sum therefore covers
   every block since the epoch started, and each block refines the earlier ones.
#. Result. At a block end b of the coarse kind with ``b - e0 + 1 >= N`` and R not zero,

   * ``a = atan(norm16(R.re, R.im))``, with ``norm16`` and the arctangent of the
     closed timing loop (Resampler and timing, Detector and Arctangent), a full turn being 2**16
   * ``d = (a * 2**16 - 4 * St) mod 2**32``, taken as a signed 32-bit number
   * ``word = (St + floor(d / 4)) mod 2**32``

   with R and St as they stand after vector b. A block end with R = 0 gives no result.

The fourth power removes the QPSK modulation, so ``d / 4`` is the offset from St of the frequency
left in the butterfly output, unambiguous within plus or minus one eighth of a turn per symbol.
Measuring it against St keeps the estimate within one eighth of the start word. The word is
written directly, without a loop gain.

Fine tracking
^^^^^^^^^^^^^

Tracking takes the advance of the phase search's unwrapped phase over a block, which uses every
symbol. For each polarization p and phase-search output symbol t, with
``P(t) = floor(phase / 256)`` (8 bits, from ``bps_vec_i.phase``),

``delta_p(t) = ((P(t) - P(t-1) + 128) mod 256) - 128``

where ``P(t-1)`` is 0 for the first symbol of a record. Lead-in slots are skipped. The phase search
moves P by at most 32 from one symbol to the next, so ``delta_p`` is its unwrap step exactly.

``A_p(b)`` is the sum of ``delta_p`` over the four slots of every vector after the previous block
end (of any kind) up to and including vector b, or from the record start for the first block. At
a block end b of the tracking kind with ``b - e0 + 1 >= N``, the result is the step

``step = RU((A_0(b) + A_1(b)) * 2**21, k + t)``

with k and t of the copy of vector b. A block of ``4 N`` symbols and the mean over both
polarizations make this the advance in 2**-32 turn per symbol, scaled by ``2**-t``, so no divide
is needed. The step fits 31 bits.

A correction acts after ``D_foe`` vectors, within the block that follows when N is 64 or more. The
tracking loop is stable for ``foe_track_shift`` of 1 or more with blocks of 32 vectors or more.
Tracking assumes that the phase search follows the residual frequency left by the coarse estimate
without slips.

Restart and alias
^^^^^^^^^^^^^^^^^

A restart event in mode 1 at vector w starts the next attempt from the start word

* ``C - 2**30`` when the restart reason is a timeout and ``C > 2**29 - M``,
* ``C + 2**30`` when the reason is a timeout and ``C < -(2**29 - M)``,
* ``foe_freq`` of the copy otherwise,

with C taken as a signed 32-bit number and the comparisons exact. C, M and ``foe_freq`` are
those that stand before vector w enters (after vector w - 1). A timeout ends an attempt in
stage 4, so C then holds the coarse estimate with which stage 4 began. An offset close to one
eighth of a turn per symbol can be read from the other edge, a quarter of a turn off, which the
phase search cannot see and no checker hypothesis matches. The next attempt then starts from the
other reading.

Range
^^^^^

The guaranteed range is plus or minus one eighth of a turn per symbol around ``foe_freq`` (one
eighth of the symbol rate, ``2**29`` in units of f), within which the coarse estimate is
unambiguous. Offsets more than M from its edges are read directly. Closer to an edge, noise can
wrap the estimate to the other edge, and the alias rule starts the following attempt from the
other reading. A host that knows the offset approximately can center the range on it with
``foe_freq``.

Latency of the block results
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A result must be ready when vector ``b + D_foe`` enters, however the vectors are spaced. Vectors
enter at most one per clock, so the count is in clocks from the entry of the last vector that the
result needs.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Path
     - Needs vector
     - Ready after
   * - Coarse estimate of block end b
     - b
     - 23 clocks
   * - Tracking step of block end b, through the phase search
     - b + 8
     - 35 clocks

The phase search emits vector b 29 clocks after vector b + 8 enters the frequency unit (7 clocks
in this unit and 22 in the phase search), and the tracking step is ready 6 clocks later. The
vector that takes it can therefore be b + 43 at the earliest, so ``D_foe = 48`` leaves 5 vectors
to spare.

Reset and clear
^^^^^^^^^^^^^^^

``clear_i`` and ``rst_ni`` drop the vectors in flight (``vec_o.valid`` is low from the clock after
``clear_i``), every pending event and result, and set theta, f, St, C, the stage, attempt and
settings copy to 0. The next record starts from its ``sor`` vector as usual.

Blind phase search
~~~~~~~~~~~~~~~~~~

Ports
^^^^^

.. list-table::
   :header-rows: 1
   :widths: 20 6 18 56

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
     - Synchronous clear. Drops every vector in flight and resets the control state.
   * - ``rec_cfg_i``
     - in
     - ``vn_rec_cfg_t``
     - Record-class settings. Only ``modulation`` is used, and it must be stable for the record.
   * - ``blk_act_i``, ``blk_pend_i``
     - in
     - ``vn_blk_cfg_t``
     - Active and pending block-class sets. Only ``bps_phases`` and ``bps_window`` are used.
   * - ``vec_i``
     - in
     - ``vn_vec_ceq_t``
     - Derotated vector from the frequency unit.
   * - ``vec_o``
     - out
     - ``vn_vec_bps_t``
     - Output vector: 16-bit symbols, unwrapped phase and slip flag per slot, sideband.

Settings
^^^^^^^^

Each vector takes a copy of the settings as it enters the unit: ``blk_pend_i`` when it carries
``commit``, ``blk_act_i`` when it carries ``sor`` or ``leadin`` without ``commit``, and
otherwise the copy of the vector before it. Lead-in slots arrive just ahead of a record's start at
that record's issue rate, so they take the record's active set too, and the half-rate rule for 64
test phases holds for them. The copy travels with the vector. Output vector n is computed with the copy of input
vector n, so the vector that carries a mark at the output is the first one with the new settings.

* The number of test phases is ``B = 8 * 2**bps_phases`` (8, 16, 32 or 64). Test phase b
  (0 to B-1) is ``b * (pi/2) / B``. It is written below as the index ``k = b * 64 / B`` in units
  of ``2 * pi / 256``.
* The window is ``W = 2h + 1`` with ``h = floor(min(max(bps_window, 9), 65) / 2)``, so an odd
  value from 9 to 65 is used as written.

With B = 64 the 32 lanes of the unit run twice per vector. A vector whose copy has B = 64 must not
be followed by another vector in the next clock. An assertion checks this rule.

Distances
^^^^^^^^^

Symbols are numbered t = 4n + s within the record, where n counts the vectors from the one with
``sor`` (n = 0) and s is the slot. Flush vectors continue the numbering, so the last symbols of a
record have their full window.

Each symbol ``x`` of a polarization is first brought to a common scale at which the level unit is
32. With ``K = 1024`` (QPSK), ``2289`` (16-QAM) or ``4691`` (64-QAM), and for p = 0 and 1,

* ``Kc(p) = rnd(K * cos(p * pi / 128))``, ``Ks(p) = rnd(K * sin(p * pi / 128))``
* ``v(p).re = RU(x.re * Kc(p) + x.im * Ks(p), 16)``
* ``v(p).im = RU(x.im * Kc(p) - x.re * Ks(p), 16)``

Test index k = 2l + p (lane l = 0 to 31, pass p) rotates ``v(p)`` by the lane constants
``Cl(l) = rnd(1024 * cos(2 * pi * 2l / 256))`` and ``Sl(l) = rnd(1024 * sin(2 * pi * 2l / 256))``:

* ``r.re = RU(v(p).re * Cl(l) + v(p).im * Sl(l), 10)``
* ``r.im = RU(v(p).im * Cl(l) - v(p).re * Sl(l), 10)``

Each part of r is sliced to the odd level ``i = min(max(2 * floor(r / 64) + 1, -(M-1)), M-1)``
with M = 2, 4 or 8 levels per dimension for QPSK, 16-QAM and 64-QAM. A value on a threshold
therefore goes to the level above it. With ``e = r - 32 * i`` for each part, the error parts are
limited to ``a = min(|e.re|, 127)`` and ``b = min(|e.im|, 127)`` for every modulation, and the
distance is their exact squared sum:

``D(k, t) = a**2 + b**2``

D runs from 0 to 32,258 and takes 15 bits, so it needs no clamp. Since v has the same scale for
every modulation, one unit of D is 1/4096 of the squared distance between neighbouring
constellation points, and the rounding of r is the only quantization. A coarser step would give
an error of one unit in one part and in both parts the same distance, which lets neighbouring test
phases tie on a clean signal.

An error part beyond 32 arises only outside the outer levels. The limit lies well above half the
level spacing because a 64-QAM symbol beyond its outer levels carries most of the phase information
of 64-QAM. A limit below half the level spacing would give such a symbol the same distance at every
test phase once it overshoots, and blind-adapted 64-QAM eyes would lose lock. With 127 its distance
keeps growing with its error up to about two level spacings beyond the outer level, which covers the
range that a marginal eye produces.

When a vector enters with B other than 64 the odd indices are not computed, and
``D(2l + 1, t) = D(2l, t)`` for its symbols. This matters only when B changes between 64 and
another value within a record, for the vectors whose windows reach across the change.

Window and decision
^^^^^^^^^^^^^^^^^^^

For symbol t the window sum of index k is

``Sum(k, t) = D(k, t-h) + ... + D(k, t+h)``

where a symbol before the start of the record has distance 0. This is the same as treating the
record as preceded by zero symbols, because a zero symbol has the same distance at every test
phase. The sum is at most 65 * 32,258 = 2,096,770 and is held in 21 bits.

The estimate ``q(t)`` is the index k, among the B indices of the settings, with the smallest
``Sum(k, t)``. Among equal sums the smallest k wins.

Unwrap and slips
^^^^^^^^^^^^^^^^

Each polarization keeps an unwrapped phase ``P`` in units of ``2 * pi / 256`` (8 bits, modulo a
full turn). It is chained through the four slots of a vector and carried to the next vector.

* ``d(t) = ((q(t) - P(t-1) + 32) mod 64) - 32``, from -32 to 31, so a jump of exactly one eighth
  of a turn is taken downwards.
* ``P(t) = (P(t-1) + d(t)) mod 256``

For the first symbol of a record ``P(t-1)`` is 0. Lead-in slots leave P unchanged, and since the
``sor`` vector restarts it, neither lead-in nor flush slots can reach the data of a record.

The slip flag of a symbol is set when ``|d(t)| >= 16``, that is when the unwrapped phase moves by
one sixteenth of a turn or more from one symbol to the next. The windows of neighbouring symbols
share all but two symbols, so such a step means the estimate sat near the ambiguity of one eighth
of a turn and the unwrap may have chosen the wrong quadrant. The flag is 0 for the first symbol
of a record, for every slot of a lead-in or flush vector, and for the invalid slots of the last
data vector (slot s is valid when ``2s < nvalid``).

Output
^^^^^^

With ``c = floor(P / 64)`` and ``m = P mod 64``, the input symbol is turned by c quarter turns
exactly as in the table of the frequency unit (``Q = c``), giving ``u``, and then

* ``y.re = sat16(RA(u.re * Cd(m) + u.im * Sd(m), 14))``
* ``y.im = sat16(RA(u.im * Cd(m) - u.re * Sd(m), 14))``

with ``Cd(m) = rnd(16384 * cos(2 * pi * m / 256))`` and ``Sd(m) = rnd(16384 * sin(2 * pi * m /
256))``. The 16-bit range cannot be reached, so the symbol keeps the scale of the input.
``vec_o.phase`` is ``256 * P``, the phase that was removed (a full turn is 2**16), and
``vec_o.slip`` is the slip flag.

Lead-in slots carry zero symbols, zero phase and no slip.

Window history
^^^^^^^^^^^^^^

The unit keeps, per polarization and test index, the running sum of D from the record start
modulo 2**21, and forms ``Sum(k, t)`` as the difference of two such prefixes modulo 2**21, which
is exact because the sum fits 21 bits. The prefixes of the last 18 vectors are held in RAMs
(``vn_ram_1r1w``) with one bank per slot, so that the four positions of either window end fall in
four different banks. Every output vector reads both ends in the same clock, so each end has its
own copy of the banks. A left end before the record start reads as 0.

.. list-table::
   :header-rows: 1
   :widths: 30 15 15 40

   * - RAM
     - Words
     - Bits
     - Instances
   * - Right window end
     - 16
     - 1,344
     - 4 per polarization (one per slot)
   * - Left window end
     - 32
     - 1,344
     - 4 per polarization (one per slot)

Look-ahead, latency and records
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The look-ahead is 8 vectors for every W. Output vector n is on ``vec_o`` exactly 22 clocks after
input vector n + 8 is on ``vec_i``, with the sideband of input vector n. The latency is the same
for every B.

When a vector with ``sor`` enters, the symbol delay line and the sideband delay line are cleared,
and the window history restarts, so no window reaches a symbol of an earlier record. The 8
outputs that leave as the ``sor`` vector and the 7 vectors after it enter are lead-in slots
(``leadin`` set, every other sideband bit 0), and the ``sor`` vector leaves as the input vector 8
places behind it enters. The flush vectors after a record supply the look-ahead of its last
vectors.

``clear_i`` and ``rst_ni`` drop every vector in flight (``vec_o.valid`` is low from the clock after
``clear_i``) and reset the settings copy and the unwrap state. The window history RAMs and the
delay lines are not reset, because the ``sor`` vector of the next record clears or masks them
before they can reach an output. A record must therefore start with its ``sor`` vector after a
reset or clear.
