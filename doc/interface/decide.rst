Decisions and bit errors
------------------------

The decision unit (``vn_decide``) slices the 16-bit symbols from the phase search, demaps them to
Gray-coded bits, and checks the bits of each polarization against a PRBS. It has no look-ahead.
Symbols, sideband and slip flags pass through unchanged, and the unit adds a decision byte per
symbol and a lock flag per polarization. The PRBS checker synchronizes by itself on each record,
tries 16 hypotheses about the channel's residual rotation and polarization order, and counts bits,
bit errors, sync attempts, losses of lock and cycle slips in 48-bit counters. With every vector it
also hands the adaptation engine the checkers' state and the symbols regenerated from their
reference bits, which the engine uses as data-aided decisions.

Slicer and Gray demapper
~~~~~~~~~~~~~~~~~~~~~~~~

Each dimension (I and Q) of a symbol is sliced on its own. ``rec_cfg_i.modulation`` sets the
number of levels ``L`` per dimension, the bits per dimension ``b`` and the level unit ``A``.

.. list-table::
   :header-rows: 1
   :widths: 25 10 10 15 40

   * - Modulation
     - ``L``
     - ``b``
     - ``A``
     - Thresholds ``t``
   * - ``MOD_QPSK``
     - 2
     - 1
     - 2048
     - 0
   * - ``MOD_QAM16``
     - 4
     - 2
     - 916
     - -2A, 0, 2A
   * - ``MOD_QAM64``
     - 8
     - 3
     - 447
     - -6A, -4A, -2A, 0, 2A, 4A, 6A

The reserved modulation value 3 acts as ``MOD_QPSK``. The level index ``j`` of a value ``v`` is
the number of thresholds ``t`` with ``v >= t`` (0 to ``L - 1``). Level ``j`` stands for the
amplitude ``(2j - L + 1) A``. Its Gray code is ``g = j xor floor(j / 2)``, so the negated level
``L - 1 - j`` has the code ``g`` with its top bit inverted.

The decision byte of a symbol holds the Gray code of I above the Gray code of Q, right aligned,
with the unused upper bits 0.

.. list-table:: Decision byte
   :header-rows: 1
   :widths: 25 25 25 25

   * - Modulation
     - I code
     - Q code
     - Bits that are 0
   * - ``MOD_QPSK``
     - bit 1
     - bit 0
     - 7:2
   * - ``MOD_QAM16``
     - bits 3:2
     - bits 1:0
     - 7:4
   * - ``MOD_QAM64``
     - bits 5:3
     - bits 2:0
     - 7:6

Every slot of every vector gets a decision byte. The output queue decides which slots are kept.

Bit order and PRBS
~~~~~~~~~~~~~~~~~~

Each polarization carries its own PRBS bit stream ``p[0], p[1], ...``. Symbol ``t`` of the
polarization carries the ``2b`` bits ``p[2bt]`` to ``p[2bt + 2b - 1]``. The first ``b`` of them
are the Gray code of I, most significant bit first, and the next ``b`` the Gray code of Q, most
significant bit first. The decision byte's ``2b`` low bits, read from the top, are therefore the
stream bits in order. Within a vector, slot 0 is the earliest symbol.

The sequences follow ITU-T O.150 and are not inverted. A polynomial ``x**N + x**M + 1`` gives the
recurrence ``p[m] = p[m - N] xor p[m - M]``.

.. list-table::
   :header-rows: 1
   :widths: 30 20 20 30

   * - ``rec_cfg_i.prbs_x``, ``prbs_y``
     - ``N``
     - ``M``
     - Polynomial
   * - ``PRBS_7``
     - 7
     - 6
     - x^7 + x^6 + 1
   * - ``PRBS_15``
     - 15
     - 14
     - x^15 + x^14 + 1
   * - ``PRBS_23``
     - 23
     - 18
     - x^23 + x^18 + 1
   * - ``PRBS_31``
     - 31
     - 28
     - x^31 + x^28 + 1

The X checker uses ``prbs_x`` and the Y checker ``prbs_y``, whichever source polarization a
hypothesis selects.

Checked symbols
~~~~~~~~~~~~~~~

A data vector is a valid vector with ``side.leadin`` = 0 and ``side.flush`` = 0. Only data vectors
are checked and counted, and only their valid slots, which are slots ``s < ceil(nvalid / 2)``.
A data vector with ``nvalid`` = 0 is checked with no bits. Lead-in and flush vectors pass through
and change no state of the checker.

Hypotheses
~~~~~~~~~~

The checker of output polarization ``p`` (0 X, 1 Y) runs 16 hypotheses at once. Hypothesis ``h``
(0 to 15) has the rotation ``r = h mod 4``, the conjugation ``c = floor(h / 4) mod 2`` and the
polarization swap ``w = floor(h / 8)``. It takes the symbols of polarization ``p xor w``, conjugates
them if ``c`` = 1, and multiplies them by ``j**r``. The checker applies this to the level indices
``(jI, jQ)`` of the sliced symbol, where negating a dimension maps ``j`` to ``L - 1 - j``:

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - ``r``
     - I level
     - Q level
   * - 0
     - ``jI``
     - ``jQ``
   * - 1
     - ``L - 1 - jQ``
     - ``jI``
   * - 2
     - ``L - 1 - jI``
     - ``L - 1 - jQ``
   * - 3
     - ``jQ``
     - ``L - 1 - jI``

When ``c`` = 1, ``jQ`` is first replaced by ``L - 1 - jQ``. The transformed levels are Gray
coded and serialized in the bit order above, which gives the hypothesis stream ``u_h[m]``. The
index ``m`` counts the stream bits of the record from 0 at the ``sor`` vector, valid slots only.
A data vector adds ``k = 2b * ceil(nvalid / 2)`` bits to every stream.

Synchronization
~~~~~~~~~~~~~~~

After ``sor`` the checker hunts. Stream bit ``m`` is checked when ``m >= N``, against the
prediction from its own past, and it is a mismatch when
``u_h[m] xor u_h[m - N] xor u_h[m - M]`` is 1. A verification window is a run of whole data
vectors. It ends with the first vector at which the count of checked bits in the window reaches
1,024 or more, and the next window starts with the following data vector.

When a window ends at data vector ``n``, every hypothesis with at most 128 mismatches and at least
256 one bits among the window's checked bits passes, and the checker selects the passing
hypothesis with the lowest index. The ``sync_attempts`` counter counts every window that ends. If
a hypothesis passed, the checker locks at data vector ``n + 4``. Vectors ``n + 1`` to ``n + 3`` are
hunted as usual (they open a new window, which the lock abandons). If none passed, the hunt simply
goes on.

The count of one bits keeps the checker from locking on a stream that is zero or nearly so. Such a
stream meets every recursion of the form above, and an equalizer that has collapsed, or a record
whose PRBS was started from an all-zero state, produces one. A window of a true PRBS stream holds
about 512 ones in 1,024 checked bits, and 128 bit errors move that by at most 128.

At data vector ``n + 4`` the checker also refuses the lock if the 31 seed bits (below) are all
zero. The hunt then goes on in the window that vector ``n + 1`` opened, as if no hypothesis had
passed.

The four-vector delay is the clock latency of the error pipeline, counted in data vectors so that
the result depends on the record alone.

Lock and loss of lock
~~~~~~~~~~~~~~~~~~~~~

At lock the checker seeds a local generator with the selected stream's last 31 bits before data
vector ``n + 4`` (``u_h[m0 - 31]`` to ``u_h[m0 - 1]``, with ``m0`` the first bit of that vector),
and from then on generates the reference ``r[m] = r[m - N] xor r[m - M]``. Every stream bit
``u_h[m]`` from ``m0`` on is a checked bit and is an error when it differs from ``r[m]``. Each bit
error therefore counts once. The ``bits`` and ``errors`` counters count only these bits.

While locked, the checked bits are cut into blocks in the same way as the windows (whole data
vectors, at least 1,024 bits, starting at the lock vector). When a block that ends at data vector
``n`` holds more than 128 errors, the checker loses lock at data vector ``n + 4``, counts it in
``lock_losses`` and starts hunting there with a new window. Vectors ``n + 1`` to ``n + 3`` are
still checked and counted in lock. A cycle slip that rotates the constellation therefore leads to
a resync within two blocks. If the record ends before vector ``n + 4``, nothing is applied.

Hunting continues on the same streams after a loss of lock, so no bits are skipped. The seed holds
the received bits, so a bit error among them gives a wrong reference, a loss of lock at the end
of the first block and a new hunt.

Reference symbols
~~~~~~~~~~~~~~~~~

While the checker of polarization ``p`` is locked with hypothesis ``h = (r, c, w)``, its
reference bits give a symbol for every valid slot of a data vector. For a vector whose first
stream bit is ``m1``, slot ``s`` carries ``r[m1 + 2bs]`` to ``r[m1 + 2bs + 2b - 1]``. The first
``b`` bits are the Gray code ``gI`` and the next ``b`` bits the Gray code ``gQ``, most significant
bit first, as in the stream. Each code gives the level index
``a = g xor floor(g / 2) xor floor(g / 4)``, which yields ``aI`` and ``aQ``.

These are levels after the hypothesis. They are taken back into the frame of the received symbol
by undoing the rotation and then the conjugation:

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - ``r``
     - I level ``jI``
     - Q level ``jQ``
   * - 0
     - ``aI``
     - ``aQ``
   * - 1
     - ``aQ``
     - ``L - 1 - aI``
   * - 2
     - ``L - 1 - aI``
     - ``L - 1 - aQ``
   * - 3
     - ``L - 1 - aQ``
     - ``aI``

When ``c`` = 1, ``jQ`` is then replaced by ``L - 1 - jQ``. The reference symbol is
``((2 jI - L + 1) A, (2 jQ - L + 1) A)`` and belongs to output polarization ``q = p xor w``, the
polarization whose symbols the hypothesis checks. Passed through the hypothesis, it gives back
exactly the reference bits.

A reference exists for the data vectors that are checked in lock, from the lock vector up to the
vector before a loss of lock. The ``sor`` vector, lead-in and flush vectors never have one. Output
polarization ``q`` is aided at a vector when one of the checkers provides its reference. When
both checkers provide a reference for the same ``q`` (both locked with different ``w``), the Y
checker's reference is taken and the other polarization is not aided.

Record start, counters and reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each record is synchronized afresh. The ``sor`` vector is checked as the first vector of a new
hunt. The stream index ``m`` restarts at 0, the window and block counts restart, and a lock or a
decision still pending from the previous record is dropped. The counters are not cleared at a
record start. They accumulate over records from hardware reset or ``clear_i``, and the host takes
differences. Each counter saturates at ``2**48 - 1``.

.. list-table:: ``ber_stat_o[p]`` (``vn_ber_stat_t``)
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Content
   * - ``lock``
     - 1 while the checker of polarization ``p`` is locked.
   * - ``hypothesis``
     - Hypothesis of the current or last lock of the record, 0 after ``sor``, reset and
       ``clear_i``.
   * - ``bits``
     - Checked bits in lock.
   * - ``errors``
     - Bit errors in lock.
   * - ``sync_attempts``
     - Verification windows that ended.
   * - ``lock_losses``
     - Losses of lock.
   * - ``slips``
     - Valid slots of data vectors with ``vec_i.slip[p]`` set.

Hardware reset and ``clear_i`` drop every vector in flight, clear every counter and put both
checkers into the hunt with no stream history. The first vector after them is expected to carry
``sor``.

Output and timing
~~~~~~~~~~~~~~~~~

``vec_o`` carries ``vec_i``'s sideband, symbols and slip flags unchanged, the decision bytes, and
``lock[p]``, which is 1 when the vector was checked in lock (for a lead-in or flush vector, the
lock state at the time it passed). A vector on ``vec_i`` in clock ``t`` is on ``vec_o`` in clock
``t + 4``. ``ber_stat_o`` includes a vector's counts from clock ``t + 6``.

``ref_o`` is valid in the same clock as the vector on ``vec_o`` and carries that vector's checker
state and reference symbols.

.. list-table:: ``ref_o`` (``vn_dec_ref_t``)
   :header-rows: 1
   :widths: 22 78

   * - Field
     - Content
   * - ``valid``
     - Equal to ``vec_o.valid``.
   * - ``lock[p]``
     - Equal to ``vec_o.lock[p]``.
   * - ``loss[p]``
     - 1 at the data vector where checker ``p`` loses lock (``n + 4``).
   * - ``hypothesis[p]``
     - Hypothesis of checker ``p`` when ``lock[p]`` is 1, otherwise 0.
   * - ``aided[q]``
     - 1 when output polarization ``q`` has a reference symbol for this vector.
   * - ``level_i[q][s]``, ``level_q[q][s]``
     - Level indices ``jI`` and ``jQ`` of the reference symbol of output polarization ``q`` in
       slot ``s``. They are 0 when ``aided[q]`` is 0, and they are not used for slots that are
       not valid.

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
   * - ``rec_cfg_i``
     - in
     - ``vn_rec_cfg_t``
     - Record-class settings. Only ``modulation``, ``prbs_x`` and ``prbs_y`` are used. They must
       be stable from the ``sor`` vector to the end of the record.
   * - ``vec_i``
     - in
     - ``vn_vec_bps_t``
     - Symbols from the phase search, at most one vector per clock.
   * - ``vec_o``
     - out
     - ``vn_vec_out_t``
     - Symbols, decisions, slip flags and lock, one vector for each input vector.
   * - ``ref_o``
     - out
     - ``vn_dec_ref_t``
     - Checker state and reference symbols of the vector on ``vec_o``, to the adaptation engine.
   * - ``ber_stat_o``
     - out
     - ``vn_ber_stat_t [2]``
     - Lock state, hypothesis and counters per polarization.
