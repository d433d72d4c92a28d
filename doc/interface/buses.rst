Bus units
---------

The memory build moves records and results over one 512-bit AXI4 master. The read DMA
(``vn_rdma``) fetches a record into a landing buffer and hands it to ingest as source beats. The
write DMA (``vn_wdma``) takes entries from the output queue and writes symbols and decisions into
two result regions. The stream build sends the same entries as an AXI4-Stream through the stream
output (``vn_sout``). All three units run on ``clk_i`` and share the sequencer's record start,
stop, abort and clear signals.

Every AXI channel follows the VALID and READY rules of AXI4. A VALID output never waits for its
READY, and the payload is held while VALID is high and READY low. During reset every AXI VALID
and READY output of these units is low, and RREADY and BREADY stay low for the first clock after
reset as well.

Both DMAs use one ID (0), INCR bursts of 64-byte beats and the bus attributes below.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Signal
     - Value
     - Note
   * - ARID, AWID
     - 0
     - Responses return in order.
   * - ARSIZE, AWSIZE
     - 6
     - 64 bytes per beat.
   * - ARBURST, AWBURST
     - 1 (INCR)
     -
   * - ARLEN, AWLEN
     - 0 to 15
     - At most 16 beats.
   * - ARCACHE, AWCACHE
     - 0x3
     - Normal, non-cacheable, bufferable.
   * - ARPROT, AWPROT
     - 0
     - Unprivileged, secure, data.

Burst splitting
~~~~~~~~~~~~~~~

A region is cut into bursts in the same way for reads and writes. Let b be the beat address of
the next beat (the byte address divided by 64) and r the number of beats left. The burst takes
``min(16 - (b mod 16), r)`` beats. Only the first burst of a region can start off a 16-beat
boundary, and only the last can be short for lack of beats, so every other burst is 16 beats long
and 1 KiB aligned. No burst crosses a 4 KiB boundary. The write DMA also issues a short burst at
the end of a record or when a region's data ends before a boundary (see below).

Every region starts on a 64-byte boundary. The low six address bits of ``src_addr``,
``dst_sym_addr`` and ``dst_dec_addr`` are ignored.

Read DMA
~~~~~~~~

Ports
^^^^^

.. list-table::
   :header-rows: 1
   :widths: 26 6 18 50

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
     - Synchronous clear of every control state. Beats held for ingest are dropped. It must be
       asserted only while ``idle_o`` is high.
   * - ``start_i``
     - in
     - 1
     - One-clock pulse that starts a record. It must be asserted only while ``idle_o`` is high
       and no beat is held.
   * - ``desc_i``
     - in
     - ``vn_desc_t``
     - Sampled at ``start_i``. ``src_addr`` and ``length`` (bytes) are used.
   * - ``stop_i``
     - in
     - 1
     - Ends the running record's input early. A pulse or a level is accepted.
   * - ``m_axi_ar*``, ``m_axi_r*``
     - out, in
     - AXI4
     - Read address and read data channels. RREADY is high from the second clock after reset.
   * - ``beat_valid_o``, ``beat_o``, ``beat_ready_i``
     - out, out, in
     - 1, ``vn_beat_t``, 1
     - Source beats to ingest, popped when valid and ready are both high.
   * - ``rd_err_o``
     - out
     - 1
     - One-clock pulse for the first failed read beat of a record.
   * - ``idle_o``
     - out
     - 1
     - High when the read side has nothing more to do on the bus (see Idle and clear).

Operation
^^^^^^^^^

A record of L bytes at ``src_addr`` occupies ``N = ceil(L / 64)`` beats. After ``start_i`` the
read DMA issues read bursts for these beats in address order, split as in Burst splitting. At most
16 bursts are outstanding, and an AR is issued only when the landing buffer has room for every
beat of the burst on top of all beats already outstanding or held. RREADY therefore stays high and
every R beat is taken in the clock it arrives. With 16 bursts of 16 beats outstanding the buffer
covers a read latency of 200 clocks at one beat per clock.

The landing buffer holds 256 beats. It is a FIFO built on a single-port RAM of 128 words of 1042
bits, which stores two beats per word and alternates write and read clocks, so it sustains one beat
in and one beat out per clock.

Beat k of the record (k = 0 to N - 1) is offered to ingest as:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Value
   * - ``data``
     - RDATA of beat k, byte j of the record at ``data[8j+7:8j]`` for the beat's 64 bytes.
   * - ``nbytes``
     - 64, except for beat N - 1, which has ``L - 64 (N - 1)``.
   * - ``last``
     - 1 on beat N - 1 only.
   * - ``err``
     - 0.

A record of length 0 issues no read and delivers one beat with ``last`` 1, ``nbytes`` 0 and
``err`` 0. Beats appear on ``beat_o`` in order and no earlier than the second clock after their R
transfer. The order of AR and R transfers is the only thing fixed on the bus side, and the AR
timing depends on the buffer room, so tests should check the beats and not the AR clocks.

Read errors and stop
^^^^^^^^^^^^^^^^^^^^

An R beat with RRESP SLVERR or DECERR (RRESP bit 1 set) ends the record's input. That beat and every
later R beat of the record are discarded. The beats received before it are still delivered, and
they are followed by one final beat with ``err`` 1, ``last`` 1, ``nbytes`` 0 and zero data.
``rd_err_o`` pulses once, two clocks after the failed R transfer. No AR is issued after the failed
beat, but every burst already issued is still taken to its RLAST. Only the first failure of a
record is reported.

``stop_i`` ends the input in the same way at the clock it is sampled, without a ``rd_err_o``
pulse. R beats arriving in that clock or later are discarded. ``stop_i`` has no effect when the
record's final beat (the beat with ``last``, or an error beat) has already been placed in the
landing buffer, and none when no record is running.

Idle and clear
^^^^^^^^^^^^^^

A record is running from ``start_i`` until its final beat is placed in the landing buffer.
``idle_o`` is high when no record is running, no AR is waiting or outstanding, and no R beat is
still expected. ``idle_o`` does not wait for ingest to take the held beats, so a soft reset can
stop the input, wait for ``idle_o`` and then assert ``clear_i`` to drop them. In normal operation
the next record starts only after the previous one's output is complete, by which time ingest has
taken every beat.

Write DMA
~~~~~~~~~

Ports
^^^^^

.. list-table::
   :header-rows: 1
   :widths: 26 6 18 50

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
     - Synchronous clear of every control state. It must be asserted only while ``idle_o`` is
       high.
   * - ``start_i``
     - in
     - 1
     - One-clock pulse that starts a record. It must be asserted only while ``idle_o`` is high.
   * - ``desc_i``
     - in
     - ``vn_desc_t``
     - Sampled at ``start_i``. ``dst_sym_addr`` and ``dst_dec_addr`` are used.
   * - ``abort_i``
     - in
     - 1
     - Soft reset of the write side. A pulse or a level is accepted.
   * - ``entry_valid_i``, ``entry_i``, ``entry_ready_o``
     - in, in, out
     - 1, ``vn_outq_entry_t``, 1
     - Entries from the output queue, popped when valid and ready are both high.
   * - ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``
     - out, out, in
     - AXI4
     - Write address, write data and write response channels. BREADY is high from the second
       clock after reset.
   * - ``wr_err_o``
     - out
     - 1
     - One-clock pulse for the first failed write response of a record.
   * - ``done_o``
     - out
     - 1
     - One-clock pulse when the record's results are completely written.
   * - ``idle_o``
     - out
     - 1
     - High when no record is running and nothing is pending on the bus.

Result layout
^^^^^^^^^^^^^

Symbol times are numbered from 0 at the record's first entry. Entry v holds symbol times 4v to
4v + 3 in its slots s = 0 to 3, and slot s is valid when ``s < ceil(nvalid / 2)``. Every entry but
the last of a record has ``nvalid`` 8, so the valid symbol times of a record are contiguous. Only
valid symbol times are written.

.. list-table::
   :header-rows: 1
   :widths: 22 26 52

   * - Region
     - Bytes of symbol time t
     - Content
   * - Symbols at ``dst_sym_addr``
     - 8t to 8t + 7
     - X.I, X.Q, Y.I, Y.Q, each 16-bit two's complement little endian (``sym[0][s].re``,
       ``sym[0][s].im``, ``sym[1][s].re``, ``sym[1][s].im``).
   * - Decisions at ``dst_dec_addr``
     - 2t, 2t + 1
     - ``dec[0][s]`` then ``dec[1][s]``.

A symbol beat therefore holds two entries and a decision beat eight. A record of T valid symbol
times writes exactly bytes 0 to 8T - 1 of the symbol region and 0 to 2T - 1 of the decision
region. The last beat of each region has WSTRB set for its valid bytes only, which always start at
byte 0 of the beat. Every other beat has all 64 strobes set. An entry with ``eor`` and ``nvalid``
0 adds no bytes but ends the record. The entry flags ``sor``, ``err``, ``lock`` and ``slip`` are
not written.

Bursts and ordering
^^^^^^^^^^^^^^^^^^^

The write DMA packs entries into beats for each region, keeps the packed beats in a 32-beat FIFO
per region, and issues a burst only when all of its beats are packed. The burst length follows
Burst splitting, with r taken as the beats packed and not yet issued. Before the record's last
entry is packed a burst is issued only at its full length, and after it whatever remains is
issued. When both regions have a burst ready, they take turns. The W beats of each burst follow
one another in AW order, with WLAST on the burst's last beat, and a W beat may be offered before
its AW is accepted. At most 16 writes are outstanding (AW issued and B not yet received).

The symbol region gets 4 beats for every 8 entries and the decision region 1, so at one entry per
clock the W channel needs 5 beats in 8 clocks. When a region FIFO is full, ``entry_ready_o`` is
low and the output queue holds the entries.

Completion and errors
^^^^^^^^^^^^^^^^^^^^^

``entry_ready_o`` is high from ``start_i`` until the entry with ``eor`` is taken, as long as
both region FIFOs have room. After that entry the remaining beats are issued, and ``done_o``
pulses once in the clock after every W beat of the record has been sent and every B response
received. The record is then no longer running.

A B response of SLVERR or DECERR (BRESP bit 1 set) pulses ``wr_err_o`` in the next clock, once per
record. Writing goes on for every entry that arrives, and ``done_o`` still pulses at the end.

Abort
^^^^^

``abort_i`` ends the record on the write side. From the next clock every entry offered is taken
and discarded, and beats not yet covered by an issued AW are dropped. Every AW already issued is
completed with its W beats, whose data and strobes are those packed for it, and every outstanding
B response is collected. ``idle_o`` then goes high, and ``done_o`` does not pulse for the aborted
record. The abort state lasts until ``clear_i`` or the next ``start_i``.

Stream output
~~~~~~~~~~~~~

Ports
^^^^^

.. list-table::
   :header-rows: 1
   :widths: 26 6 18 50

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
     - Synchronous clear of every control state. It must be asserted only while ``idle_o`` is
       high.
   * - ``start_i``
     - in
     - 1
     - One-clock pulse that starts a record. It ends a previous abort.
   * - ``abort_i``
     - in
     - 1
     - Soft reset of the output side. A pulse or a level is accepted.
   * - ``entry_valid_i``, ``entry_i``, ``entry_ready_o``
     - in, in, out
     - 1, ``vn_outq_entry_t``, 1
     - Entries from the output queue, popped when valid and ready are both high.
   * - ``m_axis_t*``
     - out, in
     - AXI4-Stream
     - TVALID, TREADY, TDATA (512), TKEEP (64), TLAST and TUSER (8).
   * - ``done_o``
     - out
     - 1
     - One-clock pulse when the TLAST beat of a record is accepted.
   * - ``idle_o``
     - out
     - 1
     - High when no beat is offered and no packet is open.

Beat format
^^^^^^^^^^^

Every entry becomes exactly one beat, and one record is one packet. With ``n = ceil(nvalid / 2)``
valid slots the beat is laid out as follows.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Bytes
     - Content
   * - 8s to 8s + 7
     - Slot s (0 to 3): X.I, X.Q, Y.I, Y.Q, each 16-bit two's complement little endian, as in the
       symbol region.
   * - 32 + 2s, 33 + 2s
     - Slot s: ``dec[0][s]``, ``dec[1][s]``, as in the decision region.
   * - 40 to 63
     - Zero.

TKEEP bits 0 to 8n - 1 and 32 to 32 + 2n - 1 are set, and every other bit is clear. Invalid slots
still carry their symbols and decisions in TDATA. TLAST is set on the beat of the entry with
``eor``. An entry with ``eor`` and ``nvalid`` 0 gives a TLAST beat with TKEEP all clear.

.. list-table::
   :header-rows: 1
   :widths: 14 22 64

   * - TUSER bit
     - Name
     - Meaning
   * - 0
     - SOR
     - The entry has ``sor``, the first beat of a record.
   * - 1
     - EOR
     - The entry has ``eor``. Equal to TLAST except on an abort beat.
   * - 2
     - ERR
     - The entry has ``err`` (input truncated by an error), or the beat closes an aborted packet.
   * - 3
     - ABORT
     - The beat closes an aborted packet and carries no data.
   * - 4, 5
     - LOCK_X, LOCK_Y
     - ``lock[0]``, ``lock[1]`` of the entry.
   * - 6, 7
     - SLIP_X, SLIP_Y
     - A cycle slip in any valid slot of polarization X or Y.

Flow and abort
^^^^^^^^^^^^^^

The stream output has one output register. ``entry_ready_o`` is high when the register is empty or
its beat is accepted in the same clock, so an entry is taken only when its beat can be offered in
the next clock. Backpressure on TREADY therefore stays in the output queue, and the stream runs at
one beat per clock when TREADY is high. ``done_o`` pulses in the clock after a beat from an entry
with ``eor`` is accepted.

A packet is open from its first beat until its TLAST beat is accepted. ``abort_i`` never withdraws
an offered beat. From the next clock every entry offered is taken and discarded. Once the offered
beat (if any) is accepted, an open packet is closed by one beat with TLAST 1, TKEEP all clear, zero
data and TUSER ERR and ABORT set (0x0C). ``idle_o`` is high once that beat is accepted, or at once
when no packet is open. The abort state lasts until ``clear_i`` or the next ``start_i``.

Storage and FIFO wrappers
~~~~~~~~~~~~~~~~~~~~~~~~~

Every array over 4,096 bits sits behind a RAM wrapper, which builds it from ASAP7 macros (see RAM
macros below). Neither RAM has a reset, and its contents are undefined until written.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Module
     - Behaviour
   * - ``vn_ram_1rw``
     - One port without write mask. With ``en_i`` high, ``we_i`` high writes ``wdata_i`` at
       ``addr_i``, and ``we_i`` low reads it, with ``rdata_o`` valid in the next clock.
       ``rdata_o`` is defined only in the clock after a read.
   * - ``vn_ram_1r1w``
     - One read and one write port. ``rdata_o`` is valid in the clock after ``re_i``. A read of
       the address written in the same clock returns the old word.
   * - ``vn_fifo_flop``
     - Flop FIFO of DEPTH words with the head on ``data_o`` (first-word fall-through). A pushed
       word is at the head in the next clock when the FIFO was empty. ``count_o`` counts the
       words held.
   * - ``vn_fifo_sp``
     - FIFO of DEPTH words (even, at least 4) for widths and depths over 4,096 bits, on one
       ``vn_ram_1rw`` of DEPTH / 2 words of 2 WIDTH bits. It sustains one push and one pop per
       clock. A word pushed into an empty FIFO is at the head in the next clock. ``count_o``
       counts every word held, including words on their way to the head, so ``empty_o`` can be
       high while ``count_o`` is not zero.
   * - ``vn_rst_sync``
     - Asserts ``rst_no`` with ``rst_ni`` and releases it on the second rising clock edge after
       ``rst_ni`` rises.

Both FIFOs take ``push_i`` only while ``full_o`` is low and ``pop_i`` only while ``empty_o`` is
low, and ``clear_i`` empties them in one clock, winning over a push or pop in the same clock.

RAM macros
^^^^^^^^^^

Each wrapper picks one macro type at elaboration and tiles the array with it. ``vn_ram_1rw`` uses
the single-port ``fakeram7`` macros (64x28, 128x64, 256x256, 2048x39) and ``vn_ram_1r1w`` the
``fakeregfile`` macros (32x46, 64x64, 128x64), named by words and bits. The type with the least
total Liberty area wins, with 100 um2 added per tile for its halo and pin access. Unused width is
padded with zeros, the upper address bits select a depth bank, and the bank of the last read is
registered to select the read data. The register-file write mask is tied high. Arrays of 4,096 bits
or less stay flops.

Register-file tiles are used even for the 16-word banks of the phase search window, because each
bank in flops would take 21,504 flops.

The butterfly history of the short loop gives its ``vn_ram_1r1w`` the read address and enable one
clock ahead, and the wrapper registers them in one copy for every 8 columns of tiles, so that the
read pins of the macros are driven by flops alone. The history is then read in every clock in
which the short loop's error queue holds an entry, and the read data is used only after the head
of the queue has left it. The other histories and arrays take the read in the clock of the read.

The simulation models of the macros are in ``rtl/common/macros`` and keep the names and pins of
the platform's LEF views, and each instantiates one of two parameterized bodies (``vn_sram_model``
or ``vn_regfile_model``). A write leaves ``rd_out`` unchanged, and a register-file read of the
word written at the same edge returns the old word. Synthesis reads the macros as Liberty cells
and leaves the models out.

.. list-table::
   :header-rows: 1
   :widths: 34 16 22 10 10 8

   * - Instance
     - Words x bits
     - Macro
     - Tiles each
     - Instances
     - Build
   * - ``vn_stats_hist`` copies
     - 4096 x 32
     - ``fakeram7_2048x39``
     - 2
     - 16
     - both
   * - ``vn_stats`` snapshot
     - 1024 x 256
     - ``fakeram7_256x256``
     - 4
     - 1
     - both
   * - ``vn_outq`` queue
     - 128 x 674
     - ``fakeram7_128x64``
     - 11
     - 1
     - both
   * - ``vn_rdma`` landing buffer
     - 128 x 1042
     - ``fakeram7_128x64``
     - 17
     - 1
     - memory
   * - ``vn_wdma`` region buffers
     - 16 x 1038
     - ``fakeram7_64x28``
     - 38
     - 2
     - memory
   * - ``vn_bps_window`` right end
     - 16 x 1344
     - ``fakeregfile_32x46``
     - 30
     - 8
     - both
   * - ``vn_bps_window`` left end
     - 32 x 1344
     - ``fakeregfile_32x46``
     - 30
     - 8
     - both
   * - ``vn_adapt_hist`` MIMO
     - 128 x 780
     - ``fakeregfile_128x64``
     - 13
     - 1
     - both
   * - ``vn_adapt_hist`` butterfly
     - 64 x 1736
     - ``fakeregfile_64x64``
     - 28
     - 1
     - both

The queue and buffer shapes are those of ``vn_fifo_sp``, which stores word pairs at twice the
width and half the depth.
