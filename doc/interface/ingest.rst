Ingest and output queue
-----------------------

Ingest (``vn_ingest``) takes source beats of 512 bits, one record at a time, and turns them into
sample groups for the resampler, up to 16 samples per tributary each. On the way the samples are
unpacked to 12 bits, deskewed per tributary, cleared of DC, normalized in gain and low-pass
filtered ahead of the resampler (see Anti-alias filter). Ingest is the last point in the datapath that can stall. It pops a beat
only when it holds enough sample credits for the resampler input buffer and enough output credits
for the output queue, so nothing after it ever waits.

In the stream build the beats come from the stream input (``vn_sin``), which frames one AXI4-Stream
packet per record. In the memory build they come from the read DMA. At the other end of the
datapath the output queue (``vn_outq``) holds result vectors until the sink takes them, and returns
the output credits.

Every rounding in this section is written ``rnd(v, s)``, which is ``v / 2**s`` rounded to the
nearest integer with ties away from zero. For a two's complement v it equals
``floor((v + 2**(s-1) - [v < 0]) / 2**s)``. ``satN(v)`` clamps v to the N-bit two's complement
range, and ``floor`` is the arithmetic shift.

Ingest ports
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 6 18 52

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
     - Synchronous clear of every control state. It wins over ``rec_start_i`` in the same clock.
   * - ``abort_i``
     - in
     - 1
     - Stops popping beats. The stop holds until ``clear_i`` or the next ``rec_start_i``.
   * - ``rec_start_i``
     - in
     - 1
     - One-clock pulse that starts a record.
   * - ``rec_cfg_i``
     - in
     - ``vn_rec_cfg_t``
     - Record-class settings. They must be valid in the ``rec_start_i`` clock and stable until
       the next record starts. Ingest uses ``pack``, ``adc_bits``, ``deskew`` and the ``dc_*``
       and ``gain_*`` fields.
   * - ``beat_valid_i``, ``beat_i``, ``beat_ready_o``
     - in, in, out
     - 1, ``vn_beat_t``, 1
     - Source beats. A beat is popped in a clock where valid and ready are both high.
   * - ``grp_o``
     - out
     - ``vn_grp_t``
     - Sample groups to the resampler, registered. The samples are the anti-alias filter's 13-bit
       output.
   * - ``samp_credit_ret_i``
     - in
     - 5
     - Sample credits returned by the resampler this clock, per tributary (0 to 16).
   * - ``ocred_ret_valid_i``, ``ocred_ret_i``
     - in
     - 1, 16
     - Output credit return at each data vector issue, ``r - S_min`` in two's complement.
   * - ``ocred_pop_i``
     - in
     - 1
     - One pulse per entry popped from the output queue, worth ``S_min``.
   * - ``s_min_i``, ``s_min_valid_i``
     - in
     - 6, 1
     - ``S_min`` of the running record and its valid flag.
   * - ``dc_est_o``
     - out
     - 4 x 16
     - DC estimate per tributary, two's complement with 4 fraction bits (12-bit sample LSBs).
   * - ``gain_est_o``
     - out
     - 4 x 16
     - Gain estimate per tributary, unsigned with 12 fraction bits (4096 is 1.0).

Record layout and unpacking
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A record is a sequence of time instants. At time t, tributary k (0 XI, 1 XQ, 2 YI, 3 YQ) is the byte
at offset ``4t + k`` with 8-bit packing, or the little-endian 16-bit word at offset ``8t + 2k``
with 16-bit packing. A beat carries ``beat_i.nbytes`` valid bytes from byte 0 of ``beat_i.data``,
so it holds ``c = floor(nbytes / 4)`` time instants with 8-bit packing and ``c = floor(nbytes /
8)`` with 16-bit packing. Every beat of a record except the last must be full (64 bytes), which
gives 16 or 8 samples per tributary.

The significant bits are left aligned in the container. The number of significant bits is
``b = min(max(adc_bits, 6), 10)``, further limited to 8 with 8-bit packing. Bits below the
significant ones are cleared, and the result is placed left aligned in the 12-bit sample:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Packing
     - 12-bit sample of tributary k at time t of the beat
   * - 8-bit
     - ``{byte[4t+k] & mask8, 4'b0000}`` with ``mask8`` keeping the upper b bits of the byte
   * - 16-bit
     - ``word[8t+2k][15:4] & mask12`` with ``mask12`` keeping the upper b of the 12 bits

Full scale is therefore -2048 to 2047 for every ADC width. Lanes from c on are zero at every later
point of ingest and in ``grp_o``.

Deskew
~~~~~~

Each tributary is delayed by a whole number of samples, so that the group stream keeps the same
number of samples per tributary as the record and never needs a sample that has not arrived. With
``s_k = min(max(deskew[k], -64), 64)`` (``deskew[k]`` read as 8-bit two's complement) and
``M = max(s_0, s_1, s_2, s_3)``, tributary k is delayed by ``d_k = M - s_k`` samples (0 to 128).
Sample t of tributary k after deskew is

``x_k[t] = u_k[t - d_k]`` for ``t >= d_k``, and 0 for ``t < d_k``,

where ``u_k`` is the unpacked input and t counts samples from the record start. A positive
``deskew[k]`` thus compensates a tributary that lags the others by that many samples. The last
``d_k`` input samples of tributary k do not reach the output. The group of a beat keeps the beat's
sample count c.

DC removal
~~~~~~~~~~

The loops below run in sample time. Their index n counts the groups of the record from 0, one per
popped beat, whatever the spacing of the beats in clocks. All four tributaries use the same rules
with their own state. For tributary k and group n with c valid samples ``x[i]`` (i = 0 to c - 1):

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Quantity
     - Definition
   * - State ``D``
     - 33-bit two's complement, 21 fraction bits. ``D(-1) = dc_preset[k] * 2**17``.
   * - Applied DC ``a(n)``
     - ``floor(D(n-4) / 2**21)`` when ``dc_enable`` is set, otherwise 0. ``D(m)`` for m < 0
       is ``D(-1)``.
   * - Output ``y[i]``
     - ``sat12(x[i] - a(n))``
   * - Error ``e(n)``
     - ``sum(x[i]) - c * a(n)``, exact
   * - Update
     - ``D(n) = sat33(D(n-1) + e(n) * 2**(15 - dc_shift))`` when ``dc_enable`` is set and
       ``dc_freeze`` is clear, otherwise ``D(n) = D(n-1)``
   * - ``dc_est_o[k]``
     - ``floor(D / 2**17)``, the upper 16 bits of the state

The applied value is the state truncated to whole sample LSBs. The loop removes the bias that the
truncation would leave, because the state settles where the mean error is zero. The step per
sample is ``2**-(dc_shift + 6)``, so a full beat of 16 samples moves the estimate by at most a
quarter of the error, and the loop is stable at every ``dc_shift`` despite its delay of 4 groups.

Gain normalization
~~~~~~~~~~~~~~~~~~

The gain loop drives the mean magnitude of the output toward ``gain_target`` (an unsigned integer
in 12-bit sample LSBs). By default one gain, tributary 0's state, serves all four tributaries and
is estimated from all four. With ``gain_per_trib`` set, each tributary has its own state.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Quantity
     - Definition
   * - State ``G``
     - 32-bit unsigned, 28 fraction bits. ``G(-1) = gain_preset[k] * 2**16`` (shared mode
       ``gain_preset[0]``).
   * - Applied gain ``g(n)``
     - ``floor(G(n-6) / 2**16)`` when ``gain_enable`` is set, otherwise 4096. ``G(m)`` for
       m < 0 is ``G(-1)``.
   * - Output ``z[i]``
     - ``sat12(rnd(y[i] * g(n), 12))``
   * - Magnitude sum ``s(n)``
     - ``sum(|y[i]|)`` over the tributary, or over all four tributaries in shared mode
   * - Error ``e(n)``
     - ``sat18(w * c * gain_target - floor(s(n) * g(n) / 2**12))`` with w = 1, or 4 in shared
       mode
   * - Update
     - ``G(n) = min(max(G(n-1) + e(n) * 2**(15 - gain_shift), 0), 2**32 - 1)`` when
       ``gain_enable`` is set and ``gain_freeze`` is clear, otherwise ``G(n) = G(n-1)``
   * - ``gain_est_o[k]``
     - ``floor(G / 2**16)``, the upper 16 bits of the state (shared mode tributary 0's state on
       all four)

With ``gain_enable`` clear the output equals the DC stage output exactly. The error compares
``w * c * gain_target`` with ``s(n) * g(n)``, which is the magnitude sum of the output before its
rounding and saturation. The step per sample is ``2**-(gain_shift + 13)`` in gain units. The loop
gain per full beat is about ``w * c * gain_target * 2**-(gain_shift + 13) / g``, and it must stay
below 0.25 for a stable loop with a delay of 6 groups (for example ``gain_shift`` of 4 or more
with a target of 512 in shared mode).

A group with fewer samples, including an empty final group, updates both loops with its own c.
After the last group of a record both loops apply the updates of every group, so
``dc_est_o`` and ``gain_est_o`` read after the record hold ``D(N-1)`` and ``G(N-1)`` for N groups.
When a record starts, both states load their presets (in the clock after ``rec_start_i``), and
the estimates show the presets until the first update.

Output groups
~~~~~~~~~~~~~

The groups that enter the anti-alias filter hold ``z[i]`` of tributary k in ``samp[k][i]`` for
i < ``count``, and 0 above, as 12-bit values. ``count`` is the c of the beat, so 0 to 16 with
8-bit packing and 0 to 8 with 16-bit packing. ``first`` is set on the record's first group,
``last`` on the group of the beat with ``beat_i.last`` or ``beat_i.err`` set, and ``err`` on the
group of a beat with ``beat_i.err`` set. An error beat carries no samples, so its group has
count 0. These groups enter the filter 5 clocks after their beat is popped. The filter splits
them as its section states (the first group loses 7 samples and a flush group follows the last),
so a group reaches ``grp_o``, with the filter's 13-bit output, 9 clocks after its beat is popped,
in pop order, and ``grp_o.valid`` is low in other clocks.

Credits
~~~~~~~

A beat charges c sample credits and c output credits, the samples it carries per tributary.
Ingest pops a beat only while both counters hold at least the charge of a full beat (16 with 8-bit
packing, 8 with 16-bit packing), and only between the load of the output credits and the beat
that ends the record. A clock in which ``abort_i`` is high, or after it, pops nothing.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Counter
     - Rule
   * - Sample credits
     - 256 after reset and ``clear_i``, not reloaded at record start. Each clock adds
       ``samp_credit_ret_i`` and subtracts the charge of a popped beat. They never exceed 256.
   * - Output credits
     - 0 after reset and ``clear_i``. At the first clock after ``rec_start_i`` in which
       ``s_min_valid_i`` is high, the counter loads ``(256 - 2) * s_min_i``. Each clock then adds
       ``ocred_ret_i`` as a two's complement number when ``ocred_ret_valid_i`` is high, adds
       ``S_min`` for ``ocred_pop_i`` and subtracts the charge of a popped beat.

A changed counter is seen by the pop decision of the next clock. The credit loop L of the
resampler input buffer runs from the clock in which a beat is popped to the clock in which the
returned credit can first pop another beat. Ingest accounts for 10 clocks of it (the pop clock, 9
clocks to ``grp_o`` and 1 clock from ``samp_credit_ret_i`` to the pop decision). The anti-alias
filter holds back 7 charged samples per tributary, so 249 credits circulate, which sustains 16
samples per clock for any L up to 27 and leaves the resampler 17 clocks from a group on ``grp_o``
to its credit on ``samp_credit_ret_i``.

The output queue holds 256 entries. Every data vector in flight holds ``S_min`` output credits
until its entry is popped, and every charged sample not yet retired holds its own credit. Only
the last data vector of a record can retire fewer than ``S_min`` samples, so the vectors that can
still reach the queue never exceed its free space by more than one. The margin of 2 entries covers
that vector, with one entry to spare. Over a complete record the returns balance the charges
exactly, so when a record has drained the output credits are back at their loaded value and the
sample credits back at 256. Ingest checks both with an assertion at the next ``rec_start_i``.

Record start, end and reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``rec_start_i`` captures the record-class settings, clears the deskew history, loads the DC and
gain states from their presets and waits for ``s_min_valid_i``. Beats can be popped from the
clock after the output credits load. The beat with ``last`` or ``err`` set ends the record's
input, and no beat is popped after it until the next ``rec_start_i``. The groups already popped
still pass through and reach ``grp_o``.

``abort_i`` only stops popping. Groups in flight still reach ``grp_o``, and the record's input
stays open until ``clear_i``. ``clear_i`` and ``rst_ni`` return every control state to its
reset value, drop the groups in flight, and reset the estimates to 0.

Stream input
~~~~~~~~~~~~

The stream input (``vn_sin``) is an AXI4-Stream slave that frames one packet per record. The
descriptor's ``length`` gives the record length in bytes. TREADY is asserted only while a record
is taking data (or a packet is being discarded), while its input buffer of two beats has room,
and never during reset or an abort. The buffer fills when ingest stops popping, so TREADY follows
ingest's credits.

.. list-table::
   :header-rows: 1
   :widths: 24 6 18 52

   * - Port
     - Dir
     - Type
     - Function
   * - ``clk_i``, ``rst_ni``, ``clear_i``
     - in
     - 1, 1, 1
     - Clock, asynchronous reset and synchronous clear (soft reset).
   * - ``start_i``, ``desc_i``
     - in
     - 1, ``vn_desc_t``
     - Record start pulse and its descriptor. Only ``length`` is used.
   * - ``stop_i``
     - in
     - 1
     - Ends the running record's input early with an error beat.
   * - ``abort_i``
     - in
     - 1
     - Stops taking input and drops every held beat.
   * - ``s_axis_*``
     - in, out
     - 512-bit
     - AXI4-Stream slave (TVALID, TREADY, TDATA, TKEEP, TLAST).
   * - ``beat_valid_o``, ``beat_o``, ``beat_ready_i``
     - out, out, in
     - 1, ``vn_beat_t``, 1
     - Beats to ingest.
   * - ``len_err_o``
     - out
     - 1
     - One-clock pulse on a length mismatch.
   * - ``idle_o``
     - out
     - 1
     - High when no beat is held.

Every TLAST beat carries its byte count in TKEEP, which must be contiguous from byte 0, and every
other beat counts as 64 bytes whatever its TKEEP. Beats are taken in order against the bytes
remaining in the record, R, which starts at ``length``. A beat of B bytes passes
``min(B, R)`` bytes to ingest and reduces R by that amount. The first of the following events
ends the record's input, and the beat that ends it has ``last`` set:

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Event at a beat
     - Outcome
   * - TLAST with B equal to R
     - Normal end.
   * - TLAST with B below R (early TLAST)
     - End with a ``len_err_o`` pulse.
   * - R reached with TLAST and B above R
     - End with a ``len_err_o`` pulse. The bytes beyond R are dropped.
   * - R reached without TLAST
     - End with a ``len_err_o`` pulse. TREADY stays high and the packet's remaining beats are
       discarded through its TLAST.

A record of length 0 takes its packet as well, and its first beat ends the input with no bytes.
Every descriptor therefore consumes exactly one packet, and a framing error never shifts later
packets onto later descriptors. A record's packet may start before the record (its beats wait in
the buffer), but never before the previous record's input has ended.

``stop_i`` during a record's input sends one beat with ``err`` and ``last`` set and no bytes, and
the rest of the record's packet, through its TLAST, is then discarded. Outside a record's input
``stop_i`` has no effect.

``abort_i`` drops TREADY and every held beat, including the one offered to ingest, and the unit
takes nothing until ``clear_i``. The unit tracks whether the input stream is inside a packet
(a beat without TLAST was taken since the last TLAST). This state survives ``clear_i``. If the
soft reset came in mid-packet, the unit discards input through the TLAST of that packet before the
next record takes a beat, so a later packet never runs under the wrong descriptor. After
``rst_ni`` the stream is taken to be at a packet boundary.

Output queue
~~~~~~~~~~~~

The output queue (``vn_outq``) is a 256-entry FIFO of ``vn_outq_entry_t``. Every data vector on
``vec_i`` is pushed (``valid`` set, ``leadin`` and ``flush`` clear), including an end vector with
``nvalid`` 0. Lead-in and flush slots are dropped. The entry copies ``sor``, ``eor``, ``err``,
``nvalid``, ``lock``, ``slip``, ``sym`` and ``dec`` from the vector.

.. list-table::
   :header-rows: 1
   :widths: 24 6 18 52

   * - Port
     - Dir
     - Type
     - Function
   * - ``clk_i``, ``rst_ni``, ``clear_i``
     - in
     - 1, 1, 1
     - Clock, asynchronous reset and synchronous clear, which empties the queue.
   * - ``vec_i``
     - in
     - ``vn_vec_out_t``
     - Result vectors.
   * - ``entry_valid_o``, ``entry_o``, ``entry_ready_i``
     - out, out, in
     - 1, ``vn_outq_entry_t``, 1
     - Head entry to the sink, popped when valid and ready are both high.
   * - ``pop_credit_o``
     - out
     - 1
     - Pulses in the clock after each pop.

An entry can be popped at the earliest in the clock after its push. The queue never receives a push
while full, because the output credits cover it, and an assertion checks this.
