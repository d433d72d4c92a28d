Frequency derotation and phase search
=====================================

Carrier recovery takes the butterfly output (one 14-bit complex symbol per polarization and slot,
four slots per vector) through two units. The frequency unit (``vn_foe``) removes a frequency
offset with a parallel four-phase NCO. The phase search (``vn_bps``) then finds the carrier phase
of every symbol by blind phase search over B test phases and a window of W symbols, unwraps it,
and derotates the symbol. The symbols leave as 16-bit values with their phase and a cycle-slip
flag.

Both units follow the vector rules of the core. History advances only on valid vectors, every
input vector yields exactly one output vector, and the sideband leaves with the data it belongs to.
Constellation points lie at odd multiples of the level unit A per dimension in the input domain of
both units and in the output of the phase search (A = 2048 for QPSK, 916 for 16-QAM, 447 for
64-QAM).

Notation
--------

All arithmetic is on integers with exact intermediate results.

* ``RU(v, s) = floor((v + 2**(s-1)) / 2**s)`` rounds to nearest with ties toward plus infinity.
* ``RA(v, s)`` rounds ``v / 2**s`` to nearest with ties away from zero.
* ``satN(v)`` saturates to the N-bit two's complement range.
* ``rnd(v)`` for a table constant is ``floor(v + 0.5)``. Every table constant is non-negative, and
  the generator checks that no constant lies within 1e-6 of a rounding tie, so any double-precision
  evaluation gives the same tables.

Frequency derotation
--------------------

Ports
~~~~~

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
     - Synchronous clear. Drops every vector in flight and resets the NCO and the settings copy.
   * - ``rec_cfg_i``
     - in
     - ``vn_rec_cfg_t``
     - Record-class settings. Only ``modulation`` is used, and it must be stable for the record.
   * - ``blk_act_i``, ``blk_pend_i``
     - in
     - ``vn_blk_cfg_t``
     - Active and pending block-class sets. Only ``foe_freq``, ``foe_closed`` and
       ``foe_gain_shift`` are used.
   * - ``vec_i``
     - in
     - ``vn_vec_ceq_t``
     - Butterfly output vector.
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

Operation
~~~~~~~~~

The frequency word f is a signed 32-bit number, in units of 2**-32 turn per symbol. The supported
range is -2**29 to 2**29 (one eighth of the symbol rate). The unit loads f with ``foe_freq`` from
``blk_act_i`` when a vector with ``sor`` enters it, and from ``blk_pend_i`` when a vector with
``commit`` enters it (the commit wins when both are set). The marked vector is the first one
derotated with the new value. Between these loads f changes only by the corrections of the
closed loop.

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

A value of f outside the supported range is applied as written, because the NCO works modulo a
full turn. Note that f and ``f + 2**30`` differ by a quarter turn per symbol, which the phase
search cannot tell apart.

Latency and reset
~~~~~~~~~~~~~~~~~

Every input vector appears on ``vec_o`` exactly 7 clocks after it is on ``vec_i``. ``clear_i`` and
``rst_ni`` drop the vectors in flight (``vec_o.valid`` is low from the clock after ``clear_i``),
set theta, f and the settings copy to 0, drop every correction in flight, and the next record
starts from its ``sor`` vector as usual.

Closed loop
~~~~~~~~~~~

A differential fourth-power estimator works on the unit's own output and combines both
polarizations. Its result corrects f in vector time.

Vectors are counted as they enter the unit, every valid vector (lead-in, data and flush alike)
taking the next index m. Each vector takes a copy of ``foe_closed`` and ``foe_gain_shift`` by the
rule that loads f: ``blk_pend_i`` with ``commit``, ``blk_act_i`` with ``sor`` and without
``commit``, and otherwise the copy of the vector before it. Vectors with ``sor`` or ``commit``
are reload vectors.

#. Kept slots. A slot of output vector m is kept when the vector is a data vector (neither
   ``leadin`` nor ``flush``), the slot is valid (``2s < nvalid``) and its energy
   ``e = y.re**2 + y.im**2`` lies on a ring whose points all sit on the diagonals. Such rings
   form QPSK constellations. The limits lie halfway between neighbouring ring energies, with the
   level unit A of the modulation:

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
#. Pairs. Within a polarization, symbol t of a record is slot s of vector m, and symbol t - 1 is
   slot s - 1 of the same vector or, for s = 0, slot 3 of the vector before it. A kept symbol t
   whose symbol t - 1 is also kept forms a pair. Slot 0 of a vector with ``sor`` forms no pair.
#. Fourth power of each pair, with ``RU`` as in Notation, ``norm16`` as in the closed timing
   loop (Resampler and timing, Closed timing loop) and complex squares
   ``(a + ib)**2 = a**2 - b**2 + 2iab``:

   * ``z1 = y(t) * conj(y(t-1))``, exact
   * ``w1 = norm16(z1.re, z1.im)``
   * ``w2 = RU(w1**2, 15)`` for each part
   * ``w4 = RU(w2**2, 17)`` for each part

   A slot that forms no pair gives ``w4 = 0``. The normalization of z1 gives every pair nearly
   the same weight whatever its ring, so the inner rings of 16-QAM and 64-QAM count as much as
   the outer ones. The parts of w2 and w4 fit 18 bits.
#. Sum. ``S(m)`` is the sum of ``w4`` over both polarizations and the four slots, exact
   (21 bits).
#. Phase. ``theta(m) = atan(norm16(S(m).re, S(m).im))``, using the arctangent of the closed
   timing loop. A full turn is 2**16, and a zero sum gives 0.
#. Correction. ``delta(m) = floor(theta(m) * 2**14 / 2**g)`` with g the ``foe_gain_shift`` of the
   copy of vector m, when vector m is a data vector and its copy has ``foe_closed`` set, and 0
   otherwise. ``theta / 4`` is the residual frequency in turns per symbol, within plus or minus
   one eighth of a turn, and ``theta * 2**14`` is that residual in units of f.

A correction derived from vector m applies from vector m + 24 on (D = 24). For a vector m that
is not a reload vector,

``f(m) = (f(m-1) + delta(m-24)) mod 2**32``

when vector m - 24 is neither before the latest reload vector nor before the first vector after
reset or ``clear_i``, and ``f(m) = f(m-1)`` otherwise. A reload vector takes ``foe_freq`` as
before, so ``foe_freq`` is the starting value at every record start and commit, and corrections
from vectors before it are dropped. While ``foe_closed`` is clear every correction is 0 and the
unit runs open loop. A correction takes 24 vectors to act, so ``foe_gain_shift`` must be 5 or more
for a stable loop.

The estimator follows the unit's output by 16 clocks and its result for vector m is ready in the
clock in which vector m + 24 can first enter. Its pipeline advances with the vectors, so the
output remains a function of the record and the settings alone.

Blind phase search
------------------

Ports
~~~~~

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
~~~~~~~~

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
~~~~~~~~~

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
limited to ``a = min(|e.re|, 31)`` and ``b = min(|e.im|, 31)``, and the distance is their exact
squared sum:

``D(k, t) = a**2 + b**2``

D runs from 0 to 1,922 and takes 11 bits, so it needs no clamp. Since v has the same scale for
every modulation, one unit of D is 1/4096 of the squared distance between neighbouring
constellation points, and the rounding of r is the only quantization. A coarser step would give
an error of one unit in one part and in both parts the same distance, which lets neighbouring test
phases tie on a clean signal.

When a vector enters with B other than 64 the odd indices are not computed, and
``D(2l + 1, t) = D(2l, t)`` for its symbols. This matters only when B changes between 64 and
another value within a record, for the vectors whose windows reach across the change.

Window and decision
~~~~~~~~~~~~~~~~~~~

For symbol t the window sum of index k is

``Sum(k, t) = D(k, t-h) + ... + D(k, t+h)``

where a symbol before the start of the record has distance 0. This is the same as treating the
record as preceded by zero symbols, because a zero symbol has the same distance at every test
phase. The sum is at most 65 * 1,922 = 124,930 and is held in 17 bits.

The estimate ``q(t)`` is the index k, among the B indices of the settings, with the smallest
``Sum(k, t)``. Among equal sums the smallest k wins.

Unwrap and slips
~~~~~~~~~~~~~~~~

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
~~~~~~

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
~~~~~~~~~~~~~~

The unit keeps, per polarization and test index, the running sum of D from the record start
modulo 2**17, and forms ``Sum(k, t)`` as the difference of two such prefixes. The prefixes of the
last 18 vectors are held in RAMs (``vn_ram_1r1w``) with one bank per slot, so that the four
positions of either window end fall in four different banks. Every output vector reads both ends
in the same clock, so each end has its own copy of the banks. A left end before the record start
reads as 0.

.. list-table::
   :header-rows: 1
   :widths: 30 15 15 40

   * - RAM
     - Words
     - Bits
     - Instances
   * - Right window end
     - 16
     - 1,088
     - 4 per polarization (one per slot)
   * - Left window end
     - 32
     - 1,088
     - 4 per polarization (one per slot)

Look-ahead, latency and records
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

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
