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
   * - ``blk_act_i``, ``blk_pend_i``
     - in
     - ``vn_blk_cfg_t``
     - Active and pending block-class sets. Only ``foe_freq`` is used.
   * - ``vec_i``
     - in
     - ``vn_vec_ceq_t``
     - Butterfly output vector.
   * - ``vec_o``
     - out
     - ``vn_vec_ceq_t``
     - Derotated vector, with the sideband of ``vec_i`` unchanged.

Operation
~~~~~~~~~

The frequency word f is ``foe_freq`` read as a signed 32-bit number, in units of 2**-32 turn per
symbol. The supported range is -2**29 to 2**29 (one eighth of the symbol rate). The unit loads f
from ``blk_act_i`` when a vector with ``sor`` enters it, and from ``blk_pend_i`` when a vector with
``commit`` enters it (the commit wins when both are set). The marked vector is the first one
derotated with the new value.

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
search cannot tell apart. ``foe_closed`` and ``foe_gain_shift`` are not used in this build, and the
unit runs open loop whatever their values.

Latency and reset
~~~~~~~~~~~~~~~~~

Every input vector appears on ``vec_o`` exactly 7 clocks after it is on ``vec_i``. ``clear_i`` and
``rst_ni`` drop the vectors in flight (``vec_o.valid`` is low from the clock after ``clear_i``),
set theta and f to 0, and the next record starts from its ``sor`` vector as usual.

Closed loop
~~~~~~~~~~~

The closed loop is planned as follows and is not built. An estimator is placed on the unit's own
output and combines both polarizations.

#. Every valid symbol slot of a data vector (neither lead-in nor flush) is classified by its
   energy ``|y|**2``. The classifier keeps the rings whose points all lie on the diagonals, which
   form QPSK constellations: every symbol for QPSK, the rings at ``2 A**2`` and ``18 A**2`` for
   16-QAM, and the rings at ``2 A**2``, ``18 A**2`` and ``98 A**2`` for 64-QAM. The thresholds lie
   halfway between neighbouring ring energies.
#. For each polarization, each kept symbol that follows a kept symbol in the previous symbol time
   gives ``v = (y(t) * conj(y(t-1)))**4``, scaled to 16 bits.
#. The values of both polarizations and the four slots are summed per vector.
#. The phase of the sum, divided by 4, is the residual frequency in turns per symbol. Its range is
   plus or minus one eighth of a turn, which sets the supported range of f.
#. The loop adds the residual, shifted right by ``foe_gain_shift``, to f.

A correction derived from vector n applies from vector n + 24 on (D = 24 vectors). The estimator
and its arctangent take fewer than 24 clocks, and its pipeline advances on valid vectors, so the
output stays a function of the record and the settings alone. The closed loop needs no further
ports. ``foe_freq`` remains the starting value at every record start and commit.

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
therefore goes to the level above it. With ``e = r - 32 * i`` for each part, the quantized squared
distance is

``D(k, t) = min(floor((e.re**2 + e.im**2) / 64), 15)``

When a vector enters with B other than 64 the odd indices are not computed, and
``D(2l + 1, t) = D(2l, t)`` for its symbols. This matters only when B changes between 64 and
another value within a record, for the vectors whose windows reach across the change.

Window and decision
~~~~~~~~~~~~~~~~~~~

For symbol t the window sum of index k is

``Sum(k, t) = D(k, t-h) + ... + D(k, t+h)``

where a symbol before the start of the record has distance 0. This is the same as treating the
record as preceded by zero symbols, because a zero symbol has the same distance at every test
phase. The sum is at most 975.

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

Look-ahead, latency and records
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The look-ahead is 8 vectors for every W. Output vector n is on ``vec_o`` exactly 21 clocks after
input vector n + 8 is on ``vec_i``, with the sideband of input vector n. The latency is the same
for every B.

When a vector with ``sor`` enters, the distance history, the symbol delay line and the sideband
delay line are cleared. The 8 outputs that leave as the ``sor`` vector and the 7 vectors after it
enter are lead-in slots (``leadin`` set, every other sideband bit 0), and the ``sor`` vector leaves
as the input vector 8 places behind it enters. The flush vectors after a record supply the
look-ahead of its last vectors.

``clear_i`` and ``rst_ni`` drop every vector in flight (``vec_o.valid`` is low from the clock after
``clear_i``) and reset the settings copy and the unwrap state. The distance history and the delay
lines are not reset, because the ``sor`` vector of the next record clears them before they can
reach an output. A record must therefore start with its ``sor`` vector after a reset or clear.
