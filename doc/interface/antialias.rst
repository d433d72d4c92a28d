Anti-alias filter
-----------------

The anti-alias filter (``vn_aaf``) band-limits the sample stream ahead of the resampler. Without
it, a record taken at more than 2 samples per symbol would fold the receiver noise above the
resampler output band onto the signal (at 8 samples per symbol the in-band noise density rises by
6 dB). The filter sits inside ingest, after gain normalization, and drives ``grp_o``. Each of the
four tributaries has its own copy of one real, linear-phase FIR of 15 taps. All four copies use
the same coefficient set, which is chosen once per record from ``rec_cfg_i.ratio``. The filter
works in sample time on the variable-count groups of ingest and removes its own group delay, so
the resampler receives exactly the N samples per tributary that ingest delivers, each one the
filter output centered on the input sample of the same index.

Every rounding in this section is stated exactly, and ``floor`` is the arithmetic shift. The
filter's input samples are 12-bit values and its output samples 13-bit values, and nothing is
saturated.

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 6 18 54

   * - Port
     - Dir
     - Type
     - Function
   * - ``clk_i``, ``rst_ni``
     - in
     - 1, 1
     - Clock and asynchronous active-low reset.
   * - ``clear_i``
     - in
     - 1
     - Synchronous clear of every control state. Groups in flight are dropped.
   * - ``load_i``
     - in
     - 1
     - Loads the coefficient set selected by ``ratio_i``. Ingest pulses it in the clock after
       ``rec_start_i``.
   * - ``ratio_i``
     - in
     - 32
     - The record's ``ratio`` (input samples per output sample, 28 fraction bits).
   * - ``grp_i``
     - in
     - ``vn_grp_t``
     - Groups after gain normalization, at most one per clock. The samples lie within -2048 to
       2047.
   * - ``grp_o``
     - out
     - ``vn_grp_t``
     - Filtered groups to the resampler, registered. The samples are 13-bit two's complement
       (``vn_rs_samp_t``).

Coefficient sets
~~~~~~~~~~~~~~~~

A set holds 15 integer taps ``h[0]`` to ``h[14]`` with 14 fraction bits (16384 is 1.0). Every set
is symmetric (``h[14 - j] = h[j]``) and its taps add up to exactly 16384, so the DC gain is
exactly 1.0. The set is selected from the ratio r, read as an unsigned number in units of
``2**-28``:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Ratio
     - Set
   * - ``r <= 0x1000_0000`` (1.0, 2 samples per symbol or fewer)
     - 0, the unit center tap. The output equals the input exactly.
   * - ``r > 0x1000_0000``
     - ``min(ceil(r / 2**26) - 4, 12)``, so set s serves ratios above ``1 + (s - 1) / 4`` up
       to ``1 + s / 4``. Ratios above 4.0 use set 12.

The taps ``h[0]`` to ``h[7]`` of each set are listed below (``h[7]`` is the center tap).

.. list-table::
   :header-rows: 1
   :widths: 10 10 10 10 10 10 10 10 10

   * - Set
     - h[0]
     - h[1]
     - h[2]
     - h[3]
     - h[4]
     - h[5]
     - h[6]
     - h[7]
   * - 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - 0
     - 16384
   * - 1
     - 183
     - 125
     - -607
     - 669
     - 288
     - -2209
     - 4184
     - 11118
   * - 2
     - -125
     - -392
     - 396
     - 694
     - -1266
     - -947
     - 5130
     - 9404
   * - 3
     - -266
     - 158
     - 672
     - -213
     - -1497
     - 253
     - 5127
     - 7916
   * - 4
     - 218
     - 497
     - 70
     - -936
     - -967
     - 1301
     - 4772
     - 6474
   * - 5
     - 363
     - 309
     - -376
     - -1057
     - -491
     - 1813
     - 4656
     - 5950
   * - 6
     - 240
     - -112
     - -735
     - -915
     - 96
     - 2278
     - 4567
     - 5546
   * - 7
     - -81
     - -525
     - -853
     - -545
     - 699
     - 2604
     - 4358
     - 5070
   * - 8
     - -300
     - -671
     - -751
     - -204
     - 1047
     - 2682
     - 4077
     - 4624
   * - 9
     - -410
     - -671
     - -583
     - 62
     - 1242
     - 2646
     - 3790
     - 4232
   * - 10
     - -455
     - -596
     - -385
     - 294
     - 1365
     - 2556
     - 3491
     - 3844
   * - 11
     - -441
     - -464
     - -165
     - 502
     - 1440
     - 2424
     - 3171
     - 3450
   * - 12
     - -372
     - -290
     - 60
     - 680
     - 1474
     - 2264
     - 2847
     - 3058

The low-pass sets are weighted least-squares designs. The pass band of set s reaches the roll-off
edge of a root-raised-cosine signal with roll-off 0.2 at the lowest ratio of the set
(``0.3 / r`` of the input sample rate), and the stop band starts at the folding frequency of the
resampler output at the highest ratio (``0.5 / r``). The stop band has three times the weight of
the pass band. The taps are rounded to integers, and the center tap takes the rounding residue.
Noise above 1.4 times the symbol rate, the only part that can fold into the signal band, is
attenuated by at least 24 dB in every set (set 1 has no such noise below the input Nyquist
frequency). The pass band droops by up to 3.3 dB at the roll-off
edge, which the equalizer absorbs. The table is generated by a script committed beside the RTL.

Filter arithmetic
~~~~~~~~~~~~~~~~~

For one tributary let ``x[0]`` to ``x[N-1]`` be the samples that ingest delivers for the record,
with ``x[t] = 0`` for ``t < 0`` and ``t >= N``. The filter forms the causal sum

``z[t] = h[0] * x[t] + h[1] * x[t-1] + ... + h[14] * x[t-14]``

exactly, and the output sample t (t = 0 to N - 1) is

``w[t] = floor((z[t+7] + 8192) / 16384)``

which is a rounding to nearest with ties toward plus infinity. ``w[t]`` is therefore centered on
``x[t]``. The set does not change within a record. The folded products reach 29 bits and their
sum 32 bits. The magnitudes of the taps of a low-pass set add up to 1.16 to 1.69, so the output
can leave the input range. For any 12-bit input it lies within -3456 to 3455, both ends being
reached with set 1, and fits 13 bits. Set 0 passes the input unchanged.

Groups
~~~~~~

The input groups of a record are numbered g = 0 to L, where group L has ``last`` set. Group g
carries ``c_g`` samples (``grp_i.count``), and ``s_g`` is the number of samples in the groups
before it, so ``N = s_L + c_L``. The filter emits one output group for each input group and one
flush group after group L. With D = 7:

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Output group
     - Samples, in ``samp[k][0]`` upward
     - Marks
   * - For input group g
     - ``w[t]`` for every t with ``max(s_g - D, 0) <= t < s_g + c_g - D``
     - ``first`` copied from the input group. ``last`` and ``err`` clear.
   * - Flush group
     - ``w[t]`` for every t with ``max(N - D, 0) <= t < N``
     - ``last`` set, ``err`` copied from group L, ``first`` clear.

``count`` is the number of samples listed, and every lane from ``count`` up is 0. The counts of a
record therefore add up to N, but their split over the groups differs from the input: the groups
of the first 7 samples come out shorter (group 0 has ``count = c_0 - 7`` when ``c_0 >= 7``), and
the flush group carries the last ``min(N, 7)`` samples. An output group of count 0 is sent as
well. A record that ends on an error beat (count 0) still gets its flush group. An empty record
gives one group of count 0 with ``first`` set, followed by a flush group of count 0 with
``last`` set. Every output group has ``valid`` set.

Timing
~~~~~~

The output group of an input group appears on ``grp_o`` 4 clocks after that group is on
``grp_i``. The flush group follows the output group of group L in the next clock. The clock after
group L never carries an input group, because ingest pops no beat after the end of a record
until the next ``rec_start_i``.

Inside ingest, ``grp_o`` of ingest therefore follows the popped beat by 9 clocks, and ingest's
share of the sample credit loop becomes 10 clocks (the pop clock, 9 clocks to ``grp_o``, and the
clock from ``samp_credit_ret_i`` to the pop decision). The filter withholds 7 charged samples per
tributary from the start of a record until its flush group, so 249 of the 256 sample credits are
left for the loop. At 8 samples per clock the buffer rule ``8 * L + 32`` then allows a loop of
up to 27 clocks, which leaves the resampler 17 clocks from a group on ``grp_o`` to its credit.
Sample and output credits still balance over every record, because the filter delivers exactly
the samples that were charged.

Pipeline
~~~~~~~~

The filter is folded. In each of the 16 lanes of a tributary, the stage after ``grp_i`` forms the
eight sums ``x[t-j] + x[t-14+j]`` (j = 0 to 6) and the center sample, the next stage multiplies
each by its tap, the third adds the eight products down to two, and the fourth adds those two
with the rounding constant and saturates. A history of the last 14 samples of each tributary
supplies the window across group boundaries. It advances by the group's count, and the first
group of a record reads zeros in its place.

Record start, clear and reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The coefficient set is loaded on ``load_i`` and is held for the record. ``load_i`` must not come
while a group is in the filter. The first group of a record (``first`` set) sees zeros in place of
the history and restarts the removal of the first 7 samples, so a record that was cut short by
``clear_i`` leaves nothing behind. ``clear_i`` and ``rst_ni`` drop the groups in the pipeline and
a pending flush group, and load set 0. ``grp_o.valid`` is low in the clock after ``clear_i``.

Noise folding
~~~~~~~~~~~~~

White noise across the ADC band at 8 samples per symbol (ratio 4.0), decimated by 4 as the
resampler does at zero fractional phase, rises in density within the signal band by 6.05 dB
without the filter and by 0.01 dB after set 12. For 64-QAM with an in-band SNR of 24 dB and the
noise spread over the whole ADC band, a 31-tap least-squares equalizer at 2 samples per symbol
reaches 18.8 dB without the filter and 24.8 dB with it. Both figures come from the bit-exact
arithmetic above on simulated records.
