Adaptation
----------

The adaptation engine (``vn_adapt``) adapts the coefficient registers of the butterfly and of the
MIMO filter from one symbol per polarization of every data vector. It forms an error for that symbol
after the phase search, multiplies it with the filter inputs that produced the symbol, sums the
products over an interval of K vectors and adds the scaled sums to the 32-bit coefficient registers
a fixed number of vectors later. The butterfly adapts from the error itself. The MIMO filter adapts
from the error mapped back through the butterfly center taps onto the four real tributaries, unless
it is frozen. Errors follow the constant modulus algorithm (CMA), the radius-directed algorithm
(RDE, 16- and 64-QAM) or decision-directed LMS (DD), chosen by the host or by update counts. In the
automatic mode a first stage of calibration sets the MIMO filter from the tributaries' timing tones
before the butterfly adapts. A singularity guard keeps the Y filters a mirror of the X filters for
the first updates of a record, and a determinant monitor on the center taps reports a collapse of
both outputs onto one polarization. The host can take a snapshot of every coefficient register and
read it while the record runs.

Everything happens in vector time. Which vectors contribute, when an interval ends and at which
vector the increments take effect depend only on the record and the settings, so the reference
model can replay every update.

Notation
~~~~~~~~

``rnd(S, s)`` and ``sat(v, w)`` are those of the equalizer section (rounding to nearest with ties
away from zero, two's complement saturation), and ``rnd(S, 0) = S``. Every sum and product below is
exact. Complex values are written ``a.re + j a.im``, and ``conj`` negates the imaginary part.

Vector indices count the vectors of a record from the one with ``side.sor`` (index 0). Flush
vectors continue the count, and lead-in slots have no index. The index of a vector is the same at
the output of every unit. A data vector is a vector with an index that is not a flush vector.

Symbols used
~~~~~~~~~~~~

Data vector v contributes slot ``s = v mod 4`` of each polarization, which is butterfly output
sample ``n = 8 v + 2 s``. Slot s of the last data vector contributes only when ``2 s < nvalid``.
Flush vectors, lead-in slots and the remaining slots contribute nothing. A vector that does not
contribute still counts towards the interval.

For data vector v and polarization p the engine uses the following values.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Symbol
     - Source
   * - ``y``
     - Butterfly output, slot s of vector v (``vn_vec_ceq_t``, 14-bit parts).
   * - ``z``
     - Phase-search output, slot s of vector v (``vn_vec_bps_t.sym``, 16-bit parts).
   * - ``Pb``
     - Phase-search phase of that slot (``vn_vec_bps_t.phase``, a full turn is 2**16).
   * - ``Pf``
     - Frequency-unit phase of that slot (``phase_o`` of ``vn_foe``, the upper 16 bits of the NCO
       phase ``phi(v, s)``, common to both polarizations).

Errors
~~~~~~

The error ``e`` of a polarization has 16-bit real and imaginary parts. It is zero in mode frozen
and for a symbol that does not contribute. The modulation is ``rec_cfg_i.modulation``, and A is
the level unit of the carrier section (2048 QPSK, 916 16-QAM, 447 64-QAM).

**CMA and radius-directed.** With ``q = y.re**2 + y.im**2`` and a target energy R,

* ``g = sat(rnd(R - q, 9), 16)``
* ``e.re = rnd(y.re * g, 14)``, ``e.im = rnd(y.im * g, 14)``

so that ``e = y (R - |y|**2) / 2**23``. The parts need no saturation. CMA uses the constant R2 of
the modulation. The radius-directed error uses the energy of the nearest ring, which is the ring
whose index equals the number of thresholds that q reaches or exceeds. For QPSK the single ring is
R2, so the radius-directed error equals the CMA error.

.. list-table:: Target energies
   :header-rows: 1
   :widths: 14 26 30 30

   * - Modulation
     - CMA R2
     - Ring energies (ring 0 first)
     - Thresholds
   * - QPSK
     - 8,388,608 (2 A**2)
     - 8,388,608
     - none
   * - 16-QAM
     - 11,075,539 (13.2 A**2, rounded)
     - 1,678,112, 8,390,560, 15,103,008 (2, 10 and 18 A**2)
     - 5,034,336, 11,746,784 (6 and 14 A**2)
   * - 64-QAM
     - 11,588,922 (58 A**2)
     - 399,618, 1,998,090, 3,596,562, 5,195,034, 6,793,506, 9,990,450, 11,588,922,
       14,785,866, 19,581,282 (2, 10, 18, 26, 34, 50, 58, 74 and 98 A**2)
     - 1,198,854, 2,797,326, 4,395,798, 5,994,270, 8,391,978, 10,789,686, 13,187,394,
       17,183,574 (6, 14, 22, 30, 42, 54, 66 and 86 A**2)

**Decision-directed.** Each part of z is sliced to the odd level
``i = min(max(2 * floor(z / (2 A)) + 1, -(M-1)), M-1)`` with M = 2, 4 or 8 levels per dimension,
so a value on a threshold goes to the level above it, and the decision is ``d = A i``. The
difference ``w = d - z`` is turned back into the butterfly output frame by the total phase that
the carrier recovery removed from the symbol:

* ``P = (Pf + Pb) mod 2**16``
* ``k = floor((P + 32) / 64) mod 1024``, ``Q = floor(k / 256)``, ``m = k mod 256``

The difference is first turned by Q quarter turns counter-clockwise, exactly:

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Q
     - ``u.re``
     - ``u.im``
   * - 0
     - ``w.re``
     - ``w.im``
   * - 1
     - ``-w.im``
     - ``w.re``
   * - 2
     - ``-w.re``
     - ``-w.im``
   * - 3
     - ``w.im``
     - ``-w.re``

and then by the frequency unit's table ``C(m)``, ``S(m)`` (``FOE_COS`` and ``FOE_SIN`` of
``vn_carrier_tab_pkg``):

* ``e.re = sat(rnd(u.re * C(m) - u.im * S(m), 14), 16)``
* ``e.im = sat(rnd(u.im * C(m) + u.re * S(m), 14), 16)``

so that ``e = (d - z) exp(j 2 pi P / 2**16)`` to within the table resolution.

**Data-aided.** In stage 4 of the automatic mode, an output polarization that is aided at vector v
takes the decision unit's reference symbol of slot s in place of the slicer decision d (see
Reference symbols in Decisions and bit errors). Everything else is as for the decision-directed
error, and the error is called data-aided. Polarizations that are not aided, and both
polarizations in the forced decision-directed mode (``adapt_mode`` 3), use the slicer decision.
Lock and reference are those that the decision unit formed for vector v itself, whenever the
engine reads them.

**Measures.** With the error of every data vector the engine passes the following values to the
controller. The powers are exact integers and are formed in every mode.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Value
     - Content
   * - Contributing
     - 1 when slot s of the vector contributes.
   * - Lock, per checker
     - ``lock[p]`` of the decision unit for vector v.
   * - Aided, per polarization
     - 1 when the error is data-aided. It is 0 for a symbol that does not contribute.
   * - ``E``, per polarization
     - Decision error power ``(d.re - z.re)**2 + (d.im - z.im)**2`` with the slicer decision d,
       never the reference. It is below 2**32.
   * - ``V``, per polarization
     - Dispersion ``|R - q|`` with ``q = y.re**2 + y.im**2`` and the ring energy of the nearest
       ring as R when the mode in use is radius-directed, R2 otherwise. It is below 2**27.

``E`` and ``V`` are 0 for a symbol that does not contribute.

Gradients
~~~~~~~~~

For the butterfly, ``X[m]`` and ``Y[m]`` are its complex input samples (the MIMO output, as in the
equalizer section, zero before the record). The gradient of an interval is summed over its data
vectors v, with ``n = 8 v + 2 s`` and tap k from 0 to 30:

* ``G_xx[k] = sum of e_X conj(X[n - k + 15])``, ``G_xy[k] = sum of e_X conj(Y[n - k + 15])``
* ``G_yx[k] = sum of e_Y conj(X[n - k + 15])``, ``G_yy[k] = sum of e_Y conj(Y[n - k + 15])``

where ``e_X`` and ``e_Y`` are the errors of the X and Y polarization of vector v.

For the MIMO filter the error of vector v is mapped through the conjugate transpose of the
butterfly center taps ``c_xx``, ``c_xy``, ``c_yx`` and ``c_yy`` (tap 15, the 16-bit multiplier
values ``sat(rnd(a, 16), 16)`` of the capture described below):

* ``F_X = conj(c_xx) e_X + conj(c_yx) e_Y``
* ``F_Y = conj(c_xy) e_X + conj(c_yy) e_Y``
* ``r_0 = sat(rnd(F_X.re, 14), 16)``, ``r_1 = sat(rnd(F_X.im, 14), 16)``,
  ``r_2 = sat(rnd(F_Y.re, 14), 16)``, ``r_3 = sat(rnd(F_Y.im, 14), 16)``

With ``x_i[m]`` the MIMO input of tributary i (13 bits, zero before the record), the gradient of
filter ``4 o + i`` and tap k (0 to 14) is

``G[4o + i][k] = sum of r_o x_i[n - k + 7]``

because MIMO output sample n is the butterfly input sample at the center tap of symbol n.

The center taps for vector v are the butterfly coefficient registers as they stood for butterfly
output vector ``64 floor(v / 64)``, so they change every 64 vectors whatever the interval.

At the end of an interval that makes an update, every coefficient register gets the increment

``inc = sat(rnd(G, sh), 32)``

for the real and imaginary parts alike, with the step shift ``sh`` of the table. The shift is read
from the settings of the interval's last vector m, and the mode and stage are those in effect at
m. Each register then becomes ``sat(a + inc, 32)`` (this happens in the filter, see the equalizer
section).

.. list-table:: Step shifts
   :header-rows: 1
   :widths: 18 32 50

   * - Filter
     - Mode in use at m
     - Shift
   * - Butterfly
     - CMA
     - ``adapt_mu_cma_shift``, or a step shift in the automatic mode (below)
   * - Butterfly
     - Radius-directed
     - ``adapt_mu_rde_shift``
   * - Butterfly
     - Decision-directed, forced
     - ``adapt_mu_dd_shift``
   * - Butterfly
     - Decision-directed, stage 4
     - ``adapt_mu_da_shift`` when the error of each polarization was data-aided in at least one
       vector that the update uses, ``adapt_mu_dd_shift`` otherwise
   * - MIMO
     - Forced modes, stages 1 to 3
     - ``adapt_mu_mimo_shift``
   * - MIMO
     - Stage 4
     - ``adapt_mu_mimo_dd_shift``

In the automatic mode the CMA shift steps with the number B of updates that the attempt made in
stages 1 to 3 before this one (see Acquisition controller). It is ``adapt_mu_cma_step2_shift`` when
``adapt_cma_step2_updates`` is not zero and ``B >= adapt_cma_step2_updates``, otherwise
``adapt_mu_cma_step1_shift`` when ``adapt_cma_step1_updates`` is not zero and
``B >= adapt_cma_step1_updates``, and ``adapt_mu_cma_shift`` in every other case.
For a short update (see Intervals and updates) B is replaced by the number of earlier updates
whose interval ends lie at or after the latest record start, initializing commit or restart that
took effect at or before m. The short loop chooses its shift before the controller has seen the
preceding updates, so it cannot use the controller's count.

The filters drop the increments of taps that are inactive at the vector where they take effect,
so a tap count changed by commit applies to increments from the same vector as to the filter
output. In the automatic mode the engine also masks the increments of an update by the stage in
effect at m. A masked increment is zero.

.. list-table:: Increment masks of the automatic mode
   :header-rows: 1
   :widths: 14 14 72

   * - Filter
     - Stage at m
     - Increments kept
   * - Butterfly
     - 1 to 3
     - Taps k with ``|k - 15| <= floor(acq_bfly_taps / 2)`` of every filter.
   * - Butterfly
     - 4
     - All.
   * - MIMO
     - 1 to 3
     - None when ``cal_enable`` and ``cal_hold`` are both set. Otherwise taps k with
       ``|k - 7| <= floor(acq_mimo_taps / 2)`` of the filters ``4 o + i`` with
       ``floor(o / 2) = floor(i / 2)``, and of every filter when ``acq_mimo_cross`` is 1.
   * - MIMO
     - 4
     - Every tap of the filters ``4 o + i`` with ``floor(o / 2) = floor(i / 2)``, and of every
       filter when ``adapt_mimo_dd_cross`` is 1.

The forced modes mask nothing. When ``adapt_mimo_frozen`` is set at m, the MIMO filter gets no
increment from that update.

Intervals and updates
~~~~~~~~~~~~~~~~~~~~~

An interval ends at data vector v when the number of data vectors since the previous interval end
(or since the record start), v included, reaches ``K = max(adapt_interval, 88)`` with the
``adapt_interval`` of vector v. In the automatic mode, while the stage in effect at v (see
Acquisition controller) is 0 to 3 and ``acq_blind_interval`` of vector v is not zero, K is that
value instead. The interval end makes an update when the mode in use at v is not frozen.
Otherwise its sums are discarded and nothing else happens. Sums of an interval that the record
ends before completing are discarded too.

An update whose interval ends at vector m is short when the mode is automatic, the stage in effect
at m is 1, 2 or 3 and ``acq_blind_delay`` of vector m is 32. Its delay is then **D = 32**. Every
other update has **D = 96**. The increments of the update take effect on MIMO output vector
``m + D`` and butterfly output vector ``m + D``, and the filters accept them with MIMO input vector
``m + D + 1`` and butterfly input vector ``m + D + 2``. A short update has no MIMO increments (see
Registers for the commit check that ensures it). A filter that receives no vector with that index
before the next record starts drops the increments. For a record of N data vectors the MIMO input
sees indices up to N + 10 and the butterfly input up to N + 9, so an update at m = N - 88 with
D = 96 still reaches the MIMO filter but not the butterfly.

The decision that the controller makes at an update takes effect at ``w = m + 96`` whatever the
delay of the update (see Acquisition controller).

D = 96 covers the latency from a butterfly input vector to the update that its error feeds. The
count below is in clocks from butterfly input vector ``m + 10``, the last one that the error of
vector m needs (2 vectors of butterfly look-ahead and 8 of phase-search look-ahead), with vectors
arriving one per clock, which is the worst case.

.. list-table:: Delay count
   :header-rows: 1
   :widths: 70 30

   * - Step
     - Clocks
   * - Butterfly, frequency unit and phase search
     - 39 (10 + 7 + 22)
   * - Error forming
     - 8
   * - Gradient summing, scaling and increment registers
     - at most 24
   * - Update strobe register
     - 1
   * - Needed
     - 72
   * - MIMO input vector ``m + 97`` (butterfly input vector ``m + 96`` less 8 clocks)
     - at least 78
   * - Butterfly input vector ``m + 98``
     - at least 88

The data-aided reference of vector m leaves the decision unit 4 clocks after m leaves the phase
search and is taken in the fourth clock of error forming, so it adds nothing to the count.

The increments of an update with D = 96 are held in the gradient engine until both filters have
taken them, so the next such interval must not end before butterfly input vector ``m + 98`` has
been accepted. This sets the minimum interval of 88 vectors (D - 8), and smaller values of
``adapt_interval`` are applied as 88.

**Short blind loop.** The blind error needs neither the phase-search look-ahead nor the carrier
path. For short updates the engine forms the CMA or radius-directed error of each vector from the
butterfly output as the vector leaves the butterfly, with the values of Errors, and sums and
scales the butterfly gradient in a loop of its own. The count below is in clocks from butterfly
input vector ``m + 2``, the last one that the blind error of vector m needs.

.. list-table:: Delay count of the short loop
   :header-rows: 1
   :widths: 70 30

   * - Step
     - Clocks
   * - Butterfly
     - 10
   * - Error forming and error queue
     - 8
   * - Gradient summing, scaling and increment registers
     - 14
   * - Needed
     - 32
   * - Butterfly input vector ``m + D + 2``
     - at least D

The short loop takes the error of vector v into its gradient sums when butterfly input vector
``v + 20`` arrives, so that the sums of the update at m are complete 14 clocks after butterfly
input vector ``m + 20``. At most two short updates are then in flight, whatever the vector rate.
The loop keeps its own copy of the settings, the stage and the guard counter, taken as the vectors
leave the butterfly, which gives the same values as after the phase search.

The short loop forms errors only for short vectors, at which the mode is automatic, the stage in
effect is 1, 2 or 3 and ``acq_blind_delay`` is 32. A short update therefore sums its gradient over
the short vectors of its interval alone. This matters for the first short update after a commit
that sets the delay to 32 in a blind stage, or that hands a forced mode to the automatic mode with
that delay, because its interval began with the delay of 96. The vectors before the commit are
left out of its increments but still count in its update values (see Acquisition controller).

The short loop scales the increments of all 31 taps of the four butterfly filters in 8 clocks
whatever the acquisition tap count, so its minimum interval is ``K_min(N) = 8`` for every
acquisition tap count N from 3 to 31. It runs at the single delay of 32 vectors, because a queue
position that depends on the delay would let a commit reorder the errors in the queue. The MIMO
filter is frozen or held while the short loop runs, because its gradient needs the center-tap
mapping and could not meet a delay of 32. Where the increments of a short update and of an update
with D = 96 that uses vectors would take effect at the same butterfly vector, which only a commit
that changes the delay or the mode within a record can cause, the butterfly takes those with
D = 96 and the short update's increments and guard write are dropped. An update with D = 96 that
uses no vector sends nothing and leaves that vector to the short update, which is the case after
every restart out of stage 4.

The blind stages take their interval and delay from ``acq_blind_interval`` and
``acq_blind_delay`` (BLK_ACQ_BLIND). A commit is rejected (REJ_ADAPT_INTERVAL, see Registers) when
the delay is neither 96 nor 32, when it is 96 and ``acq_blind_interval`` is neither zero nor at
least 88, when it is 32 and ``acq_blind_interval`` is neither zero nor at least 8, and when it is 32
in the automatic mode while the MIMO filter would adapt in the blind stages
(``adapt_mimo_frozen`` clear and not both ``cal_enable`` and ``cal_hold`` set). The
decision-directed and data-aided stages always run with D = 96 and ``K >= 88``.

The regressor histories of the butterfly and of the MIMO filter hold 128 vectors each, which
covers the largest delay of 96 vectors and the spans of both filters (4 and 2 vectors). The short
loop reads a butterfly history of its own of 64 vectors, which covers its lead of 20 vectors.

Modes
~~~~~

The engine keeps a copy of the adaptation settings that it loads from ``blk_act_i`` when a vector
carrying ``sor`` leaves the phase search and from ``blk_pend_i`` when a vector carrying ``commit``
leaves it (the commit wins when both are set). That vector is the first one to use the new values.
``adapt_mode`` 0 to 3 force a mode. With 4, the automatic mode, the acquisition controller sets the
mode from the stage in effect at the vector.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - ``adapt_mode``
     - Mode in use
   * - 0
     - Frozen. No error, no update.
   * - 1
     - CMA.
   * - 2
     - Radius-directed.
   * - 3
     - Decision-directed.
   * - 4, stage 0
     - CMA. No update is made (see Acquisition controller).
   * - 4, stage 1
     - CMA.
   * - 4, stage 2
     - Radius-directed.
   * - 4, stage 3
     - Radius-directed when ``adapt_rde_updates`` is not zero, CMA otherwise.
   * - 4, stage 4
     - Decision-directed, data-aided per output polarization (see Errors).

A commit changes the mode from its own vector on. An interval whose vectors ran in different modes
sums their errors alike and takes the shift of its last vector. A short update is the exception,
because its gradient leaves out the vectors that did not run in the short loop (see Intervals and
updates). In a forced mode the controller keeps its stage and attempt and decides nothing, so
every unit keeps its stage as well.
A commit to a forced mode leaves a stage 0 in effect up to its blind start b, so no interval end
before b makes an update, and its end at b sets r to b - 1 as in the automatic mode.

First-stage calibration
~~~~~~~~~~~~~~~~~~~~~~~

Stage 0 of the automatic mode sets the first stage from the record's own samples before the
butterfly adapts. It reads the I-Q skew of each polarization from the baud-rate tones of its I and
Q tributaries, loads the two diagonal filters of the polarization with fractional delays of plus
and minus half that skew, and then removes the phase and gain imbalance from zero-lag moments of
the first stage's own output. The results are stored, and every restart loads the first stage from
them. The unit that does this (``vn_adapt_cal``) belongs to the engine and works in vector time
like the rest of it.

The calibration assumes that the receiver applies its phase error ahead of the tributary skew, so
that the I that leaks into Q is taken at the skewed instant of Q. The channel generator of the
verification environment applies the impairments in that order. The cross filter is then c times
the deskewed I, which inverts the imbalance exactly at any skew.

**Entry.** Every record start and initializing commit (vector e, which is 0 at a record start
and c at an initializing commit c, see Record start and reset) resets the stored results to zero
skew, no weak polarization, alias index 0, initial-state index 0, ``c = 0`` and ``g = 2**14`` for
both polarizations, and the first-stage image to center taps. A restart load taken with MIMO
input vector e (restart vector e - 1) still reads the image from before. Stage 0 is entered at e
when the engine's settings copy taken at e has ``adapt_mode`` 4 and either ``cal_enable`` is set or
e lies before the handover vector h (see Blind start). A later record start or initializing commit
cuts a running stage 0 short, and its pending loads are dropped. The fields ``cal_*`` are read from the copy taken at the entry for the whole run and its
alias restarts, and ``cal_alias_eye`` and ``cal_hold`` from the copy at each update.

**Tone blocks.** Stage 0 sums the diagonal tone entries ``T_k`` (k = 0 to 3, see Tones in the
resampler section) and the sample power of every tributary over ``N_t = cal_tone_blocks`` blocks of
``L_t = 2**cal_tone_log2`` data vectors, block b holding vectors ``e + b L_t`` to
``e + (b + 1) L_t - 1``:

* ``A_b,k = sum of T_k(n)``, each part exact in 43-bit two's complement,
* ``P_b,k = sum over n and s = 0..7 of x_k(8n + s)**2`` with the 13-bit MIMO input ``x_k``, exact
  in 40 bits.

The widths hold for the largest block (``L_t = 4096``), whose tone parts stay below
``2**12 * 16 * 8191**2 < 2**42`` in magnitude and whose powers stay at or below
``2**12 * 8 * 4096**2 = 2**39``.

For polarization p, with I tributary ``2p`` and Q tributary ``2p + 1``, the six values
``A_b,2p.re``, ``A_b,2p.im``, ``A_b,2p+1.re``, ``A_b,2p+1.im``, ``P_b,2p`` and ``P_b,2p+1`` are
taken through ``norm16`` as one set (see Pull-in in the resampler section), giving ``a``, ``q``,
``pi`` and ``pq``. Each block then adds to two sums per polarization:

* ``S_p += a conj(q)``, that is ``S.re += a.re q.re + a.im q.im`` and
  ``S.im += a.im q.re - a.re q.im``, exact in 37-bit two's complement,
* ``Q_p += pi pq``, exact in 35 bits.

Every block takes its own shift, so the blocks weigh alike.

**Skew.** After the last tone block, which ends at vector ``n_t = e + N_t L_t - 1``, the engine
forms for each polarization

* ``phi = atan(norm16(S.re, S.im))`` with the arctangent of the resampler section, a full turn
  being 2**16. One turn of tone phase is one symbol of skew, and a delayed tributary's tone lags,
  so ``phi / 2**16`` is the delay of Q less the delay of I in symbols, modulo one symbol.
* ``mag = max(|S.re|, |S.im|) + floor(min(|S.re|, |S.im|) / 2)``.
* The polarization is weak when ``mag * 2**12 <= cal_tone_min * Q``. A weak polarization reads
  ``phi = 0``.
* The polarization is an alias candidate when it is not weak and ``|phi| > 256 * cal_alias_skew``.

``phi`` and the weak flag are stored per polarization. The strength ``mag / Q`` of the tone is about
the square of the tone's amplitude relative to the signal, so ``cal_tone_min`` is in units of
2**-12 of that.

**Alias list.** A read skew past ``cal_alias_skew`` can also be the value a whole symbol away. The
candidates give the list of flip sets that attempts try in order:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Candidates
     - Flip sets, index 0 first
   * - none
     - {}
   * - one, p
     - {}, {p}
   * - both
     - {}, {f}, {o}, {X, Y}

where f is the polarization with the larger ``|phi|`` (X when they are equal), which is the one
nearer half a symbol, and o the other. The alias index j points into the list.

**Loaded skew.** For the flip set of index j, polarization p loads

* ``lam = phi - 65536`` for ``phi > 0`` and ``phi + 65536`` for ``phi < 0`` when p is in the set,
* ``lam = phi`` otherwise,

so the first entry of the list (j = 0) loads the read skew itself, the nearer of the two
candidates, for every polarization. A weak polarization reads and loads zero skew. The table index
of the loaded skew is ``d = rnd(lam, 10)``, from -64 to 64. The I filter delays I by d/64 sample
and the Q filter delays Q by -d/64 sample, which at 2 samples per symbol removes ``lam / 2**16``
symbols of skew. The table ``FD[d][k]`` (``vn_adapt_cal_tab_pkg``) holds for d from -64 to 64
and k from 0 to 14 the 16-bit taps of a delay of d/64 sample, 1.0 being 2**14, such that
``sum of FD[d][k] x[n - k + 7]`` delays x by d/64 sample. Row d is fitted on the grid of 512
frequencies ``f_i = 0.5 * i / 511`` cycles per sample (i = 0 to 511). With real taps ``h_k`` and
the residual ``e_i = sum over k of h_k * exp(-2j * pi * f_i * (k - 7)) - exp(-2j * pi * f_i * d /
64)``, the taps minimize the sum over i of ``(w_i * Re e_i)**2 + (w_i * Im e_i)**2``, where ``w_i``
is 1 for ``f_i <= 0.3`` and 1e-3 above. The weight therefore applies to the same delay above the
band, not to a zero response. The system has full rank, so its least-squares solution (a QR or SVD
solver in double precision) is unique. ``FD[d][k] = rnd(h_k * 2**14)``, rounded to nearest with
ties away from zero, and no entry of the table lies within 1e-6 of a tie. The fit is symmetric, so
``FD[-d][k] = FD[d][14 - k]``, and the entry of d = 0 is the unit tap on tap 7. For example, row
d = 11 is -7, 35, -105, 246, -502, 981, -2151, 15595, 3107, -1211, 593, -284, 119, -39, 8. The
table is generated by ``rtl/adapt/gen_cal_table.py``, which calls the fit of the double-precision
twin. The model builds the same table from the fit, and its tests compare it with the
committed package, the mirror rule and the row above.

**First-stage image.** From the stored results the engine keeps an image of the 16 MIMO filters.
For polarization p with ``i = 2p``, ``q = 2p + 1``, table index d, cross factor c and gain factor
g (16-bit two's complement, 1.0 being 2**14):

* ``a[4i + i][k] = FD[d][k] * 2**16``
* ``a[4q + q][k] = sat(FD[-d][k] * g * 4, 32)``
* ``a[4q + i][k] = sat(-FD[d][k] * c * 4, 32)``

and every other register of the image is zero. With d = 0, c = 0 and g = 2**14 the image is
center taps. A load sets the MIMO registers to the image (see the equalizer section).

**Skew load.** The first stage loads the image with the loaded skews, ``c = 0`` and ``g = 2**14``
at MIMO output vector ``w_0 = n_t + 32``.

**Imbalance blocks.** ``N_q = cal_iq_blocks`` blocks of ``L_q = 2**cal_iq_log2`` data vectors
follow. Block b holds MIMO output vectors ``w_b`` to ``w_b + L_q - 1``, and its sums over the 8
samples of each of these vectors are, for each polarization with the MIMO outputs ``y_i`` and
``y_q``,

* ``R = sum of y_i y_q``, ``PI = sum of y_i**2``, ``PQ = sum of y_q**2``, exact in 41 bits.

When ``PI >= 2**14``, with ``t = bitlen(PI) - 1`` the position of the leading one,
``E = t + 1`` if ``PI >= 182 * 2**(t - 7)`` and ``E = t`` otherwise (E is log2 PI rounded), and
``s = cal_iq_shift + E - 14``, the factors become

* ``c = sat(c + rnd(R, s), 16)``
* ``g = min(max(g - rnd(PQ - PI, s + 1), 0), 32767)``

A block with ``PI < 2**14`` leaves them. The first stage loads the image with the new factors at
``w_(b+1) = w_b + L_q + 31``, 32 vectors after the block's last one, and the next block starts
there. The nudge is one step of ``c += mean(y_i y_q) / mean(y_i**2)`` and
``g -= (mean(y_q**2) - mean(y_i**2)) / (2 mean(y_i**2))`` scaled by ``2**-cal_iq_shift``, with the
divide replaced by the rounded power of two.

**End.** The last load of the run is at ``w_end = w_(N_q)`` (``w_0`` when ``N_q`` is 0). Stage 1
takes effect at the blind start ``b = max(w_end, h)``, and stage 0 is in effect between the entry
and b. A record that ends first leaves the run unfinished, and the next record enters afresh.

**Blind start.** The blind stage must not adapt from vectors that the timing pull-in has not yet
settled, so stage 1 of an entry never takes effect before the handover vector h of the record. h
is the handover vector of the resampler section (Handover), formed from the pull-in fields of the
engine's copy taken at vector 0 of the record. A commit within the record does not change it.
For an entry at vector e in the automatic mode:

.. list-table::
   :header-rows: 1
   :widths: 34 22 44

   * - Entry
     - Stage 0
     - Stage 1 takes effect at
   * - ``cal_enable`` set
     - from e
     - ``b = max(w_end, h)``
   * - ``cal_enable`` clear, ``e < h``
     - from e, no load
     - ``b = h``
   * - ``cal_enable`` clear, ``e >= h``
     - not entered
     - e

An entry without calibration runs no tone or imbalance block and makes no load. It leaves the
stored results and DONE at their entry values, and the MIMO filter keeps the registers that the
record start or commit gave it. An initializing commit at ``c >= h`` therefore starts the blind
stage at c without a wait when ``cal_enable`` is clear, and at its own ``w_end`` when it is set.
The change to stage 1 at b is the end of stage 0 of the Acquisition controller, and the first
blind update uses the vectors from b on, none of them before h. An alias restart always follows
an update in stage 1 or later, so its vector w lies after h, and its stage 0 ends at its own
``w_end``.

**Alias restart.** At a restart that advances the alias index (see Acquisition controller) from j
to j', the cross factor of every polarization that is in exactly one of the two flip sets is set to
0, and the image is formed with the loaded skews of j'. The restart load at w (equalizer section)
loads that image, and the imbalance blocks run again with ``w_0 = w``, so stage 0 is in effect from
w to the new ``w_end``, where stage 1 takes effect. The gain factors and the read skews are kept. Every other restart loads the
image as it stands.

**Timing.** The tones of vector n leave the resampler 4 clocks after the vector. The image of the
skew load is ready 18 clocks after the tones of ``n_t``, and that of an imbalance load 11 clocks
after MIMO output vector ``w_b + L_q - 1``. The 32-vector gap covers both with vectors arriving one
per clock, because the load is taken with MIMO input vector ``w + 1``, which arrives at least 33
clocks after vector ``n_t`` and at least 24 clocks after MIMO output vector ``w_b + L_q - 1``.

**Accuracy.** The limits below hold for a tone strength of at least ``cal_tone_min / 2**12`` and
the reset values of the stage-0 fields, with the channel generator's order of impairments (the
receiver's phase error ahead of the tributary skew, the gain split between I and Q). They come
from the twin's run over the 400 polarizations of acquisition draws 0 to 199 with no clock offset
(verification section, Accuracy of stage 0), rounded up.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Quantity
     - Limit
   * - Read skew against the channel's I-Q skew, modulo one symbol
     - 0.18 symbol
   * - Share of that moved by gain and phase imbalance
     - 0.025 symbol
   * - Cross factor c against the tangent of the phase error
     - 0.13
   * - Gain factor g against the channel's I-Q gain ratio divided by the cosine of the phase
       error, relative
     - 7 %
   * - Skew read back from the first-stage taps against the loaded skew, while the first stage
       holds its calibration
     - 1/128 symbol

The cross and gain limits hold when the loaded skew is the candidate nearest the channel's, and
they include the effect of the read skew's own error. Once the first stage
adapts, its taps carry a delay, gain and rotation shared with the butterfly, and no accuracy is
specified for figures read from them then.

**Guaranteed range.** A skew s with ``|s| <= 0.5`` is calibrated when its read lies within
``cal_alias_skew`` of it, or when the alias schedule reaches the flip set that loads it. A skew s
with ``|s| > 0.5`` reads as ``s - 1`` or ``s + 1`` plus the read error e, and its own value is a
candidate only if that read lies beyond ``cal_alias_skew``, that is when
``|s| + |e| < 1 - cal_alias_skew / 2**8``. With the read limit of 0.18 symbol and the reset value
of ``cal_alias_skew`` (51, 0.199 symbol) the guaranteed range is 0.62 symbol in magnitude per
polarization. A skew of up to 1 symbol can be loaded. The weakest tone strength in acquisition
draws 0 to 199 was 0.0098, at a DGD of 0.48 symbol.

Acquisition controller
~~~~~~~~~~~~~~~~~~~~~~

In the automatic mode the controller leads each record through the stages of ``vn_acq_stage_e``.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Operation
   * - 0
     - First-stage calibration and the wait for the blind start (see First-stage calibration).
       The butterfly holds the initial state that the entry or restart loaded, and the other units
       are in stage 1.
   * - 1
     - Blind CMA. The butterfly runs on its acquisition tap count, and the frequency unit holds its
       start word (when it follows the stage).
   * - 2
     - Blind radius-directed, for 16- and 64-QAM.
   * - 3
     - Frequency acquisition. Blind adaptation continues while the frequency unit forms its coarse
       estimate.
   * - 4
     - Decision-directed. An output polarization whose PRBS checker is locked is data-aided. The
       butterfly runs on its programmed tap count, and the frequency unit tracks.

Every attempt starts in stage 1 from an initial butterfly state (see the equalizer section) and the
first-stage image, which is center taps unless a calibration has run (see First-stage calibration). An
attempt whose restart advances the alias index starts in stage 0 instead. The controller acts only
at updates. The decision made at the update of the interval that ends at vector m takes effect from
vector ``w = m + 96`` on, and every unit applies it when its own vector w passes. An update with
D = 96 sends its increments to the filters with its decision. A short update sends them at
``m + D``, before the decision. The stage and attempt in effect at a vector are therefore those of
the latest decision whose w the vector has reached, or those set by the latest record start or
initializing commit.

**Stage 0.** Stage 0 is in effect at vector v when the latest entry of stage 0 or alias restart
at or before v has its blind start above v (b of the entry, ``w_end`` of the alias restart), a run
that a later entry cuts short ending at that entry.
An interval end m at which stage 0 is in effect makes no update. It forms no increments, no guard
write, no decision and no measure entry, and U, n, B and the guard counter keep their values. The
end of stage 0 is a change to stage 1 at its blind start, which sets n to 0, clears the measure
history and sets r to one less than that vector. It sends no decision to the filters, whose stage is already 1.

**Vectors used.** An update never applies increments formed in one stage or attempt to the
coefficients of another. For the update at m with delay D, the restart point ``r(m)`` is the
largest of

* w - 1 over the changes (stage changes, ends of stage 0 and restarts) that the record decided at
  earlier updates and that take effect at ``w <= m + D``, leaving out those that an initializing
  commit before w voided,
* c over the initializing commits ``c <= m`` with ``adapt_mode`` 4, whatever commits follow them
  (see Record start and reset),

and -1 without either. A change decided at an earlier update but taking effect after ``m + D``
does not count, because the increments of the update land before it. The gradient sums and the
update values below restart after the point of every change and commit, so the update at m uses
the vectors of its interval that lie after ``r(m)`` and whose slot contributes. An update with
``m <= r(m)`` uses no vector. Its increments are zero, it makes no guard write, it adds no measure
entry and the determinant monitor does not judge it, but it counts as an update everywhere else.
With D = 96 every change decided before m counts, so ``r(m)`` is the latest restart point, and
with K below 96 the first update after a change is such an update. A short update after a change
that is decided but not yet in effect uses its vectors when it lands before the change
(``m + D < w``) and none when it lands at or after it.

**Pending decision.** A short update at m while the latest decision of the controller that the
record has not voided takes effect after m (``m < w``) is passed over by the controller. It counts
in U and for the guard counter and the monitor as usual, but not in n or B, adds no measure entry
and takes none of the steps of Decision below, so it decides nothing and sets neither ACQUIRED nor
ACQ_FAILED. A firing of the monitor at such an update sets SINGULAR, pulses the guard event and
rearms the guard, but restarts nothing. Updates with D = 96 are never passed over.

**Update values.** For the vectors v that the update uses, the engine forms

* C, the number of vectors,
* ``S_V``, the sum of ``V_X(v) + V_Y(v)``, and ``S_E``, the sum of ``E_X(v) + E_Y(v)``, with the
  dispersion V and the decision error power E of the two polarizations (see Errors),
* for each polarization, whether its error was data-aided in at least one of them.

**Measure.** An update with ``C > 0`` appends the entry (S, C) to the measure history, where S is
``S_V`` when the stage at m is 1 or 2 and ``S_E`` when it is 3 or 4. The history is cleared at
every change, record start and initializing commit. With ``L = acq_measure_updates`` of the
settings at m, the smoothed measure exists once the history holds at least L entries, and it is
formed from the newest L entries as ``S_L``, the sum of their S, and ``C_L``, the sum of their C.
The measure is below a threshold T when

``S_L < T * C_L * 2**9``

which compares the mean per symbol, ``S_L / (2 C_L)``, with ``T * 2**8`` and needs no divide. A
threshold of 0 is therefore never reached.

**State.** The controller keeps its current stage (that of its latest decision, which can be ahead
of the stage in effect at m), the attempt a, the initial-state index i, the alias index j, the
number n of updates since the current stage was
decided, the number B of updates of the attempt made in stages 1 to 3, the frequency blocks F,
ACQUIRED and ACQ_FAILED. F counts the frequency blocks of N vectors (the block length of the
carrier section, from the settings at m), aligned to the record start, that lie wholly between the
vector ``w3`` at which the current stage 3 took effect and m:

``F = max(floor((m + 1) / N) - ceil(w3 / N), 0)``

**Decision.** At every update of the automatic mode that it does not pass over, the controller
takes these steps in order.

1. It chooses the step shift with the present B, then adds 1 to n, and adds 1 to B when the current
   stage is 1 to 3.
2. It sets ACQUIRED when the current stage is 4 and the lock of both checkers, read with the error
   of vector m, is 1.
3. It restarts when ACQUIRED is 0 and either the determinant monitor fires at this update or the
   current stage is 4 and ``n >= adapt_lock_updates``, provided ``a + 1 < acq_attempts``. Without
   an attempt left it sets ACQ_FAILED instead, with an ACQ_FAIL event when the flag was 0, and
   goes on with step 4.
4. Unless it restarted, it changes the stage when the condition of the current stage holds.

.. list-table:: Stage changes
   :header-rows: 1
   :widths: 14 56 30

   * - Current stage
     - Condition
     - Next stage
   * - 1
     - Smoothed measure below ``acq_cma_thresh``, or ``n >= adapt_cma_updates``
     - 2 for 16- and 64-QAM when ``adapt_rde_updates`` is not zero, 3 otherwise
   * - 2
     - Smoothed measure below ``acq_rde_thresh``, or ``n >= adapt_rde_updates``
     - 3
   * - 3
     - Smoothed measure below ``acq_eye_thresh``, or ``F >= acq_foe_blocks``
     - 4

Stage 4 is left only by a restart. A change sets n to 0, clears the measure history and sets r
to ``w - 1``. A change to stage 3 sets ``w3 = w``. A restart adds 1 to a, enters stage 1 and
sets n and B to 0. It also clears ACQUIRED and the measure history and sets r to ``w - 1``. At
vector w the engine loads the guard counter with ``adapt_guard_updates``, so the updates from the
one whose interval ends at w on are guarded.

A restart chooses between the two schedules of the next attempt. With J the length of the alias
list of the latest tone read (1 when no skew load has been made since the record start or
initializing commit), a restart for the lock timeout advances the alias index, ``j = (j + 1) mod J``, when J is
above 1 and either the smoothed measure exists and is below ``cal_alias_eye``, or the attempt that
timed out began with an alias restart and ``j + 1 < J``. The first is an eye that opened without a
lock, which a wrong I-Q pairing produces. The second rejects the pairing on trial even with a
closed eye, because the pairing it replaced may have been right for one polarization only (skews
of 0.7 and 0.3 symbol read as -0.3 and +0.3 need the second entry of the list after the first has
closed the eye). Every other restart adds 1 to i. Whether an attempt began with an alias restart is
cleared by every record start, initializing commit and other restart. An alias
restart enters stage 0 at w and reruns its imbalance blocks with the new flip set (see
First-stage calibration), and stage 1 follows at its ``w_end``.

At vector w the butterfly loads the initial state ``acq_initial[i]`` of the new attempt and the
MIMO the first-stage image. Without a calibration, i equals a and the image is center taps. The loads
replace the increments and the guard write of a restarting update with D = 96. A short restarting
update has already sent them at ``m + D``. Settings are those of the
engine's copy at m throughout.

The decision leaves the engine on ``acq_o`` (``vn_acq_event_t``) with w, the new stage and attempt,
whether it is a restart and why (lock timeout or monitor), and the initial state code. The filters
receive it with the increments of the update (see Ports). An update that neither changes the stage
nor restarts sends nothing.

**Time budget.** The alias schedule needs up to four attempts, so stage 0 and four attempts
must fit in a record of 100,000 symbols, which has 25,000 data vectors at 2 samples per symbol.
That holds when stage 0 and the pull-in end by vector 3,072 (``b <= 3,072``) and one attempt takes
at most 5,400 vectors, because the fourth attempt then ends by vector 3,072 + 4 * 5,400 = 24,672.
The attempt is counted from its restart vector w to the vector w of the next restart, with the
imbalance rerun of an alias restart, the blind and frequency stages and the decision-directed
stage up to the lock timeout. With K the interval of every stage, N the frequency block length
in vectors, ``adapt_rde_updates`` 0 and no measure threshold set, it is at most

``T = N_q (L_q + 31) + (adapt_cma_updates + adapt_lock_updates + 1) K + N (acq_foe_blocks + 1) + 188``

The last term holds the decision delays of 96 vectors of the changes to stages 3 and 4, less 4
vectors of alignment that the other terms count twice. The first term is zero for an attempt that
does not begin with an alias restart.

The table gives the longest stage limits that fit the budget at an interval of 88 vectors.

.. list-table:: Stage limits within the budget
   :header-rows: 1
   :widths: 46 27 27

   * - Field
     - Value
     - Vectors
   * - ``cal_tone_log2``, ``cal_tone_blocks``
     - 10, 2
     - skew load at ``w_0`` = 2,079
   * - ``cal_iq_log2``, ``cal_iq_blocks``
     - 7, 6
     - 954 of imbalance blocks, ``w_end`` = 3,033
   * - ``adapt_interval``, ``acq_blind_interval``, ``acq_blind_delay``
     - 88, 88, 96
     - K = 88
   * - ``adapt_cma_updates``, ``adapt_rde_updates``
     - 14, 0
     - 1,232 of blind updates
   * - ``foe_block_log2``, ``acq_foe_blocks``
     - 8, 4
     - 1,280 with the block alignment
   * - ``adapt_lock_updates``
     - 18
     - 1,584 of decision-directed updates
   * - All of an attempt
     -
     - T = 5,326

The pull-in fields must give ``h <= 3,072``. The guarantee covers the schedule of the alias
list alone. Combinations that need a fifth attempt lie outside it, among them a frequency
estimate read from the other edge of the range together with a skew flip (the frequency alias
restart takes an attempt of its own) and a closed-eye restart on top of a double flip. A monitor
firing restarts early and therefore shortens an attempt.

Note that with these limits blind adaptation at an interval of 88 does not open the eye of the
accuracy records, so the accuracy and acquisition records keep longer limits (verification plan,
Acquisition), and at their settings one attempt exceeds the budget. The budget needs the blind
stages on the short loop with the first stage adapting, which the engine does not yet support.

Singularity guard and determinant monitor
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The guard counter is loaded with ``adapt_guard_updates`` at the record's first data vector, at
vector w of a restart and at an initializing commit of the automatic mode. The load of a restart
comes with the rest of its decision, so a restart that an initializing commit voids (see Record
start and reset) loads nothing, and neither does one whose vector w is not a data vector. An
update made while the counter is not zero is guarded, and it decrements the counter. While the
counter is not zero the guard is active.

A guarded update writes filters 2 and 3 of the butterfly at the vector where its increments take
effect (butterfly output vector ``m + D``, with the D of the update), from the X filters as they
stood for butterfly output vector ``m + D - 8``:

* ``h_yy(k).re = h_xx(30 - k).re``, ``h_yy(k).im = sat(-h_xx(30 - k).im, 32)``
* ``h_yx(k).re = sat(-h_xy(30 - k).re, 32)``, ``h_yx(k).im = h_xy(30 - k).im``

for every tap k from 0 to 30, whatever the tap count. The write replaces the increments of
filters 2 and 3, and filters 0 and 1 take their increments as usual. The X filters are taken 8
vectors early to give the engine time to read them. Note that a host load of the X filters by a
commit in those 8 vectors is therefore not mirrored until the next guarded update. A guarded
update that uses no vector or that restarts makes no write.

The monitor forms, at every update, the determinant of the center taps that the interval's last
vector m uses for the MIMO mapping (the capture at butterfly output vector ``64 floor(m / 64)``):

* ``det = c_xx c_yy - c_xy c_yx`` (exact complex value, 1.0 is 2**28)
* ``t.re = sat(rnd(det.re, 14), 16)``, ``t.im = sat(rnd(det.im, 14), 16)``
* ``mag = min(|t.re| + |t.im|, 65535)``, 1.0 is 16384

``mag`` is ADAPT_DET from that update on. The monitor judges an update that is not guarded, uses
vectors, and whose capture block starts after its restart point (see Acquisition controller), which
is ``64 floor(m / 64) > r(m)``. An update with an earlier capture is not judged, because that
capture can hold center taps that a restart or an initializing commit has since replaced. At a
judged update the monitor fires when ``mag < adapt_det_thresh``. A firing sets SINGULAR, pulses the
guard interrupt event (INT_STATUS bit 23) and, when ``adapt_guard_rearm`` is set, loads the guard
counter with ``adapt_guard_updates`` again, so the following updates are guarded. A judged update
that does not fire clears SINGULAR, and an update that is not judged leaves it. A threshold of 0
never fires. In the automatic mode a firing while ACQUIRED is 0 also restarts the attempt (see
Acquisition controller).

Coefficient snapshot and readout
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Writing 1 to CTRL.COEF_SNAP requests a snapshot. The request clears SNAP_VALID. The MIMO copy is
taken at the first data vector with an index r of at least 1 that the MIMO accepts after the
request, and it holds the MIMO registers as they stood for MIMO output vector ``r - 1``. The
butterfly copy is taken when butterfly input vector ``r + 1`` is accepted and holds the butterfly
registers for butterfly output vector ``r - 1``. SNAP_VALID is set and ADAPT_SNAP_VIDX reads
``r - 1`` once both copies are taken. A request that sees no further data vector of its record
waits for the next record. A request while one is pending has no further effect.

The copy holds the upper 16 bits of every register, ``floor(a / 2**16)``, whether the tap is active
or not. A register loaded from a host coefficient h therefore reads back as h. The host reads the
copy through the MIMO_COEF_RD and BFLY_COEF_RD windows with the layouts of MIMO_COEF and BFLY_COEF
(MIMO values sign-extended to 32 bits, butterfly real part in bits 15:0 and imaginary part in bits
31:16). The engine answers a window read two clocks after the request. It answers SLVERR while
SNAP_VALID is 0 (before the first snapshot and while a request is pending) and for a word with
t = 15 (MIMO) or t = 31 (butterfly).

The first stage converges to the inverse of the tributary skew and of the gain and phase imbalance
only up to a common delay, gain and rotation that the butterfly can take over, so the taps show
these impairments relative to each other. No accuracy is specified for skew or imbalance figures
derived from the adapted taps. The twin's figures for them are in the verification section
(Accuracy of stage 0). The readout itself is specified exactly above and is what tests compare
with the reference model.

Host view
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Register
     - Field
     - Value
   * - ADAPT_STATUS
     - bits 2:0 MODE
     - Mode in use at the last data vector (0 in the frozen mode, never 4).
   * - ADAPT_STATUS
     - bit 4 GUARD
     - Guard counter not zero.
   * - ADAPT_STATUS
     - bit 5 SINGULAR
     - Result of the last monitor decision.
   * - ADAPT_STATUS
     - bit 6 SNAP_VALID
     - A completed snapshot is readable.
   * - ADAPT_STATUS
     - bits 10:8 STAGE
     - Stage in effect at the same vector as MODE.
   * - ADAPT_STATUS
     - bits 14:12 ATTEMPT
     - Attempt in effect at that vector.
   * - ADAPT_STATUS
     - bits 16, 17 AIDED_X, AIDED_Y
     - Data-aided flag of the polarization's error at the last vector whose slot contributes.
   * - ADAPT_STATUS
     - bit 18 ACQ_FAILED
     - A restart was due without an attempt left.
   * - ADAPT_STATUS
     - bit 19 ACQUIRED
     - Both checkers were locked at an update in stage 4 of the present attempt.
   * - ADAPT_UPDATES
     - bits 31:0
     - U, the number of updates since the record start.
   * - ADAPT_DET
     - bits 15:0
     - ``mag`` of the last update.
   * - ADAPT_SNAP_VIDX
     - bits 31:0
     - Vector index of the snapshot.
   * - ADAPT_STAGE_VIDX
     - bits 31:0
     - Vector index from which STAGE and ATTEMPT are in effect (w of the decision, c of an
       initializing commit, 0 after a record start).
   * - ADAPT_MEASURE
     - bits 11:0 COUNT
     - ``C_L`` of the last smoothed measure.
   * - ADAPT_MEASURE
     - bits 31:12 SUM
     - ``min(floor(S_L / 2**16), 2**20 - 1)`` of the last smoothed measure.

   * - CAL_STATUS
     - bit 0 DONE
     - The first stage holds a calibration: the skew load of the latest entry has taken effect.
   * - CAL_STATUS
     - bits 1, 2 WEAK_X, WEAK_Y
     - Weak flag of the polarization's tone.
   * - CAL_STATUS
     - bits 3, 4 CAND_X, CAND_Y
     - The polarization is an alias candidate.
   * - CAL_STATUS
     - bits 5, 6 FLIP_X, FLIP_Y
     - The polarization is in the flip set of index j.
   * - CAL_STATUS
     - bits 9:8 ALIAS
     - Alias index j.
   * - CAL_STATUS
     - bits 14:12 STATE
     - Initial-state index i.
   * - CAL_SKEW
     - bits 15:0, 31:16
     - Read skew ``phi`` of X and Y (a symbol is 2**16).
   * - CAL_X, CAL_Y
     - bits 15:0 CROSS, bits 31:16 GAIN
     - Factors c and g of the polarization (1.0 is 2**14).

The host estimates the mean per symbol of the last smoothed measure as ``SUM * 2**15 / COUNT``.
The loaded skew of a polarization follows from CAL_SKEW and its flip bit. WEAK, CAND, CAL_SKEW, CAL_X and CAL_Y show the stored results as the latest
load that the MIMO filter has taken used them (a skew load, an imbalance load or a restart load),
from the clock after that load. A read or a nudge whose load is not taken is therefore never shown,
and the record start or initializing commit that prevented the load resets the results anyway.
DONE changes in the clock after the skew load is taken, FLIP, ALIAS and STATE in the clock after
the restart's decision, and every field one clock after a record start or initializing commit
reaches the MIMO input.

MODE, STAGE, ATTEMPT, ADAPT_STAGE_VIDX, GUARD, SINGULAR, ADAPT_UPDATES, ADAPT_DET and the guard
event change in the clock after the vector that changes them leaves the phase search. AIDED_X and
AIDED_Y change in the clock after the error of the vector is formed. ACQUIRED, ACQ_FAILED,
ADAPT_MEASURE and the ACQ_FAIL event (INT_STATUS bit 24) change in the clock after the decision,
which the controller makes at most 12 clocks after the error of the interval's last vector. A
decision whose vector w the record does not reach is never shown in STAGE. SNAP_VALID and
ADAPT_SNAP_VIDX change in the clock after the butterfly copy is taken.

Record start and reset
~~~~~~~~~~~~~~~~~~~~~~

The first data vector of a record clears U, the interval count, SINGULAR and ADAPT_DET, loads the
guard counter and starts new sums. Updates and decisions still pending from the previous record are
dropped. The controller enters stage 1 with attempt 0, sets n and B to 0, sets r to -1 and clears
ACQUIRED, ACQ_FAILED, ADAPT_MEASURE, the aided flags and the measure history. It sets i and j to 0
and enters stage 0 instead of stage 1 when the settings enable it (see First-stage calibration).
Every other unit enters stage 1, attempt 0 at its own ``sor`` vector. The coefficient registers
themselves follow ``coef_init`` of the record in the filters, so ``COEF_KEEP`` carries the adapted
coefficients into the next record and adaptation continues from them.

A commit vector c with ``blk_pend_i.coef_load`` = 1 is an initializing commit. It returns the
controller and every unit to stage 1 with attempt 0 as a record start does, but keeps U, the
interval count, SINGULAR, ADAPT_DET, ADAPT_MEASURE, the aided flags and the restart points up to
c - 1, and sets ADAPT_STAGE_VIDX to c. The decisions of the interval ends m from c - 96 to c - 1
take effect at or after c but were formed before it, so they are dropped, and so is an end of
stage 0 at ``w_end >= c``, whose run the commit cuts short. A change dropped at ``w = c`` still
keeps its restart point c - 1, so the vectors before the commit are left out of the following
update as they would be without the commit. A dropped restart does not load the guard counter, in
either mode. When ``blk_pend_i.adapt_mode`` is 4 the commit also

* drops the increments and guard writes of the updates at ``m < c`` with ``m + D >= c``, which
  still count in U,
* sets r to c, so that the sums restart after the commit vector,
* loads the guard counter,
* sets i and j to 0 and enters stage 0 when ``cal_enable`` is set in the pending set or c lies
  before the handover vector h of the record (see Blind start in First-stage calibration).

In a forced mode an initializing commit leaves the sums, the increments and the guard alone, and
r becomes the latest point that remains. Of two initializing commits on the vectors c and c + 1,
the later one sets r to c + 1 when both have ``adapt_mode`` 4, and r stays at c when only the first
has it. The sums then restart after the later commit in the first case and after c in the second.

``rst_ni`` and ``clear_i`` drop every error, sum, update and decision in flight and a pending
snapshot request, clear MODE, GUARD, SINGULAR, U, ADAPT_DET and the controller's fields, and return
the controller to stage 1 with attempt 0. They also stop a running stage 0 and reset the stored
calibration and the image as an entry does. ``rst_ni`` also clears SNAP_VALID and ADAPT_SNAP_VIDX.
``clear_i`` keeps a completed snapshot, which the host can still read. The next record must start
with its ``sor`` vector, as for the other units.

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 6 20 52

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
   * - ``rec_cfg_i``
     - in
     - ``vn_rec_cfg_t``
     - Record-class settings. Only ``modulation`` is used.
   * - ``blk_act_i``, ``blk_pend_i``
     - in
     - ``vn_blk_cfg_t``
     - Active and pending block-class sets. The ``adapt_*``, ``acq_*`` and ``cal_*`` fields,
       ``foe_block_log2``, ``coef_load`` and the pull-in fields that set the handover vector are
       used.
   * - ``rs_vec_i``
     - in
     - ``vn_vec_rs_t``
     - MIMO input vector.
   * - ``mimo_vec_i``
     - in
     - ``vn_vec_mimo_t``
     - Butterfly input vector.
   * - ``bfly_vec_i``
     - in
     - ``vn_vec_ceq_t``
     - Butterfly output vector.
   * - ``foe_vec_i``, ``foe_phase_i``
     - in
     - ``vn_vec_ceq_t``, 4 x 16
     - Frequency-unit output vector and its slot phases.
   * - ``bps_vec_i``
     - in
     - ``vn_vec_bps_t``
     - Phase-search output vector.
   * - ``tones_i``
     - in
     - ``vn_rs_tones_t``
     - Timing tones of the resampler, 4 clocks after their vector on ``rs_vec_i``. Entries 0 to 3
       are used.
   * - ``mimo_coef_i``, ``bfly_coef_i``
     - in
     - ``vn_mimo_acc_t``, ``vn_bfly_acc_t``
     - Live coefficient registers (``coef_o`` of the filters).
   * - ``cal_load_valid_o``
     - out
     - 1
     - First-stage load, with MIMO input vector ``w + 1`` of a skew or imbalance load.
   * - ``cal_coef_o``
     - out
     - ``vn_mimo_acc_t``
     - First-stage image, read by the MIMO filter at a load and at a restart.
   * - ``mimo_inc_valid_o``, ``mimo_inc_o``
     - out
     - 1, ``vn_mimo_acc_t``
     - Increments for the MIMO filter, valid with MIMO input vector ``m + D + 1``.
   * - ``bfly_inc_valid_o``, ``bfly_inc_o``
     - out
     - 1, ``vn_bfly_acc_t``
     - Increments for the butterfly, valid with butterfly input vector ``m + D + 2``.
   * - ``bfly_wr_valid_o``, ``bfly_wr_o``
     - out
     - 1, ``vn_bfly_acc_t``
     - Guard write of filters 2 and 3, valid with the increments of a guarded update.
   * - ``mimo_acq_valid_o``
     - out
     - 1
     - Decision of the update for the MIMO filter, valid with MIMO input vector ``w + 1``. The
       fields are on ``acq_o``.
   * - ``bfly_acq_valid_o``
     - out
     - 1
     - Decision of the update for the butterfly, valid with butterfly input vector ``w + 2``.
       The fields are on ``acq_o``.
   * - ``acq_o``
     - out
     - ``vn_acq_event_t``
     - Controller decision. ``valid`` is set for one clock when the decision is made, and the
       other fields hold until the next decision.
   * - ``dec_ref_i``
     - in
     - ``vn_dec_ref_t``
     - Checker lock and reference of the decision unit, one per vector (see the decisions
       section).
   * - ``coef_snap_req_i``
     - in
     - 1
     - Snapshot request (CTRL.COEF_SNAP), one clock.
   * - ``win_req_i``
     - in
     - ``vn_win_req_t``
     - Window read request. Only ``WIN_MIMO_RD`` and ``WIN_BFLY_RD`` are answered.
   * - ``win_rsp_o``
     - out
     - ``vn_win_rsp_t``
     - Answer, valid for one clock, two clocks after the request. Zero otherwise.
   * - ``stat_o``
     - out
     - ``vn_adapt_stat_t``
     - Host view.
   * - ``guard_o``
     - out
     - 1
     - Monitor firing, one clock (guard interrupt event).
   * - ``acq_fail_o``
     - out
     - 1
     - ACQ_FAILED set, one clock (acquisition interrupt event).

The error of data vector v is formed 8 clocks after v leaves the phase search. The filters'
``coef_o`` must show the registers after the loads, increments and writes accepted with an input
vector from the second clock after that vector's clock on, since the engine reads the center taps,
the X filters and the snapshot at that clock.
