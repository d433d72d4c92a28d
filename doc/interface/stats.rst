Statistics
----------

The statistics unit (``vn_stats``) watches the output of the decision unit. It accumulates the
error and reference power of every symbol per polarization for EVM and SNR, counts a 64x64
constellation histogram per polarization, and captures a snapshot of 4,096 consecutive symbols
when a trigger fires. It also derives the lock, loss-of-lock and cycle-slip events of interrupt
status bits 16 to 21 and raises SNAP_DONE (bit 22). The unit only listens, so it changes nothing
on the vector path and never stalls it.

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
     - Active and pending block-class sets. Only ``stats_hist_run``, ``stats_snap_arm`` and
       ``stats_snap_trig`` are used.
   * - ``vec_i``
     - in
     - ``vn_vec_out_t``
     - Output vector of the decision unit.
   * - ``snap_trigger_i``
     - in
     - 1
     - Pulse of CTRL.SNAP_TRIGGER.
   * - ``stats_clear_i``
     - in
     - 1
     - Pulse of CTRL.STATS_CLEAR.
   * - ``win_req_i``
     - in
     - ``vn_win_req_t``
     - Host window read. The unit answers ``WIN_SNAP`` and ``WIN_HIST``.
   * - ``win_rsp_o``
     - out
     - ``vn_win_rsp_t``
     - Answer to a ``WIN_SNAP`` or ``WIN_HIST`` read, exactly 4 clocks after the request.
   * - ``stat_o``
     - out
     - ``vn_stats_stat_t``
     - Accumulators, snapshot state and snapshot vector index.
   * - ``clearing_o``
     - out
     - 1
     - High while the RAMs are being cleared.
   * - ``lock_o``, ``loss_o``, ``slip_o``
     - out
     - 2
     - Event pulses per polarization (0 X, 1 Y).
   * - ``snap_done_o``
     - out
     - 1
     - Pulse when a capture completes.

Data vectors and settings
~~~~~~~~~~~~~~~~~~~~~~~~~

The unit works on data vectors, the valid vectors with neither ``leadin`` nor ``flush`` set, and
within them on the valid slots ``s < ceil(nvalid / 2)``. Lead-in and flush vectors change no state
of the unit. Data vector ``n`` of a record is counted from 0 at the vector with ``sor``.

Each data vector takes a copy of the three statistics settings as it enters the unit:
``blk_pend_i`` when it carries ``commit``, ``blk_act_i`` when it carries ``sor`` without
``commit``, and otherwise the copy of the data vector before it. A record is open from its ``sor``
vector through its ``eor`` vector. Between records the settings in force are those of
``blk_act_i``, so a commit applied between records is seen at once in STATS_STATUS.

EVM and SNR accumulators
~~~~~~~~~~~~~~~~~~~~~~~~

For every valid slot of a data vector and each polarization, the reference point ``r`` is the
constellation point of the decision byte. Per dimension it is ``(2j - L + 1) A``, where ``j`` is the
level of the Gray code in the decision byte and ``L`` and ``A`` are those of the modulation in the
decision unit (A = 2048 for QPSK, 916 for 16-QAM, 447 for 64-QAM). With ``y`` the 16-bit symbol,
the error is ``e = y - r`` per dimension, and all products are exact.

For each polarization, a data vector with ``k`` valid slots adds

* ``k`` to ``count``,
* ``floor((E + 8) / 16)`` to ``err_pow``, with ``E`` the sum of ``e.re**2 + e.im**2`` over its
  valid slots,
* ``floor((R + 8) / 16)`` to ``sig_pow``, with ``R`` the sum of ``r.re**2 + r.im**2`` over its
  valid slots.

Both powers are therefore in units of 16 LSB squared at the symbol scale, rounded once per vector
with ties upwards. The reference power is that of the decided points, not of the symbols, so
``err_pow / sig_pow`` is the squared EVM and its inverse the SNR. The host forms the ratios.

The ``sor`` vector replaces the three values of both polarizations with its own contribution, so
they hold the current or the last record. STATS_CLEAR, ``clear_i`` and ``rst_ni`` set them to 0.
Each value saturates at ``2**48 - 1``. The average reference power is close to 2**23 per symbol
for every modulation, so a record of 2**29 symbols fits.

Histogram
~~~~~~~~~

Each polarization has a histogram of 4,096 bins. A symbol ``y`` falls into bin ``b = 64 i + q``
with

``i = min(max(floor(y.re / 128), -32), 31) + 32`` and ``q = min(max(floor(y.im / 128), -32), 31) + 32``.

The scale is the same for every modulation. The bins span -4096 to +4095 in both dimensions, the
outermost points lie at 2048 (QPSK), 2748 (16-QAM) and 3129 (64-QAM), and the points are 32, 14.3
and 7 bins apart. Symbols outside the span are counted in the edge bins.

Every valid slot of a data vector whose settings copy has ``stats_hist_run`` set adds one to the
bin of its symbol in both polarizations, including consecutive symbols in one bin. Symbols that
arrive while the RAMs are being cleared are not counted. The histogram is not cleared at a record
start, so it adds up over records until STATS_CLEAR, ``clear_i`` or ``rst_ni``.

The bins are kept in eight copies per polarization, one for each symbol slot and clock parity. A
copy is read in one clock and written in the next with the incremented count, and the next read of
the copy comes a clock later, so an update never meets another one on the same bin. Each copy
counter is 32 bits wide and stops at ``2**32 - 1``. A host read returns the sum of the eight copies
limited to ``2**32 - 1``, which is exactly ``min(n, 2**32 - 1)`` for a bin hit ``n`` times. The
copies are single-port RAMs of 4,096 words of 32 bits, 16 in all.

Snapshot
~~~~~~~~

The snapshot holds 1,024 data vectors, which are 4,096 symbol slots per polarization. Symbol
``s = 4 m + t`` is slot ``t`` of the ``m``-th captured vector. The first captured vector is the
trigger vector itself, so the snapshot starts with slot 0 of the vector on which the trigger
fired. The capture takes every following data vector, across a record end into the next record if
the record is shorter, until 1,024 vectors are stored. The invalid slots of a record's last vector
are stored as 0. The store is a single-port RAM of 1,024 words of 256 bits.

The unit is armed when it is idle and the settings copy of the data vector has ``stats_snap_arm``
set. An armed unit starts a capture on the first data vector on which the trigger of its copy of
``stats_snap_trig`` fires:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - ``stats_snap_trig``
     - The trigger fires on a data vector that
   * - ``SNAP_TRIG_SOR``
     - carries ``sor``.
   * - ``SNAP_TRIG_SLIP``
     - has the slip flag set on a valid slot of either polarization.
   * - ``SNAP_TRIG_LOSS``
     - has ``lock`` clear in a polarization whose ``lock`` was set on the previous data vector of
       the same record.
   * - ``SNAP_TRIG_HOST``
     - is the first data vector to enter the unit from the clock in which CTRL.SNAP_TRIGGER is
       written. A SNAP_TRIGGER is used or dropped by that data vector, whatever the settings.

When 1,024 vectors are stored, the unit sets STATS_STATUS.FULL, pulses ``snap_done_o`` and stays
done, so later triggers of the same record start no capture. The ``sor`` vector of the next record
returns a done unit to idle before its own trigger is judged, so at most one capture starts per
record and a trigger on record start captures every record that follows. A capture that runs into
the next record continues there, and that record then starts no capture of its own. A new capture
clears FULL when it starts. STATS_SNAP_VIDX holds the data-vector index within its record of the first captured vector.

Events
~~~~~~

The unit derives one-clock pulses per polarization from the data vectors. ``lock_o[p]`` fires on a
data vector with ``lock[p]`` set when the previous data vector of the same record had it clear, and
``loss_o[p]`` on a data vector with ``lock[p]`` clear when the previous one had it set. The ``sor``
vector counts as following a vector with ``lock`` clear. ``slip_o[p]`` fires on a data vector with
a slip flag of polarization ``p`` set on a valid slot. These pulses set INT_STATUS bits 16 to 21,
and ``snap_done_o`` sets bit 22.

Host reads
~~~~~~~~~~

A read of the HIST window returns the bin, and a read of the SNAP window the symbol word (I in bits
15:0, Q in bits 31:16). The answer comes exactly 4 clocks after ``win_req_i``. The read answers
SLVERR, and touches neither the RAM nor the counts or the capture, when any of the following holds
in the clock of the request:

* HIST: the settings in force have ``stats_hist_run`` set, an update is still in the unit's
  pipeline, or the RAMs are being cleared.
* SNAP: a capture runs or its last word is still being written, or the RAMs are being cleared.

To read the histogram the host stops counting with a commit of HIST_RUN = 0 and waits for
COMMIT_DONE. Updates of the vectors ahead of the marker leave the pipeline within 4 clocks.

Clear and reset
~~~~~~~~~~~~~~~

STATS_CLEAR, ``clear_i`` and ``rst_ni`` each start a clear of both RAMs from the next clock, which
writes 0 to every word of the histogram copies and of the snapshot in 4,096 clocks. A clear that
starts while another runs starts again from the first word. During the clear STATS_STATUS.CLEARING
is set, reads of HIST and SNAP answer SLVERR, symbols are not counted in the histogram, and no
capture starts. Each of the three also returns the snapshot to idle, clears FULL and
STATS_SNAP_VIDX, ends a capture that runs, zeroes the accumulators and drops a pending
SNAP_TRIGGER. After STATS_CLEAR the vectors that are already inside the unit can still be added
to the accumulators.

``clear_i`` and ``rst_ni`` also drop every vector in the unit, close the open record, and reset
the settings copy and the lock history. A host read is answered in every clock after a clear or a
reset, including the first. ``clear_i`` does not affect a read that is already in flight.

Timing
~~~~~~

For a data vector on ``vec_i`` in clock ``t``, the event pulses and ``snap_done_o`` are high in
clock ``t + 2``, the snapshot state in ``stat_o`` changes from clock ``t + 2``, and the
accumulators in ``stat_o`` include the vector from clock ``t + 7``.
