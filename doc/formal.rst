Formal proofs
=============

Eight units carry formal proofs: the read DMA (``vn_rdma``) for its beat accounting, the flop and
RAM FIFO behind its landing buffer (``vn_fifo_sp``), the resampler input buffer
(``vn_rs_buffer``) for nothing lost or duplicated, the sequencer (``vn_seq``) for the
shadow-register commit, the descriptor queue (``vn_desc_queue``) for order and overflow, the
AXI4-Lite slave (``vn_axil_slave``) for the handshake rules of the AMBA AXI protocol
specification, the output queue (``vn_outq``) for its credit return to ingest, and the write DMA
(``vn_wdma``) for its burst accounting. Each proof is a small wrapper module in ``dv/formal`` that
instantiates the unit, models its environment as the specification states it, and checks the
properties below. ``make formal`` runs every proof task and prints its kind, depth and result,
and then runs every wrapper in the simulator (see Simulation of the properties).

The properties are written twice in each wrapper. Immediate assertions under ``FORMAL`` are read
by the proof tools, and the same properties are written as concurrent assertions with the
project's assertion macros for simulation. The wrappers also compile under Verilator with
``--assert``. Where the unit already asserts a property, its own assertion is named in the
tables.

Method
------

Every task starts from hardware reset in its first clock, and ``rst_ni`` stays high afterwards.
Soft reset is covered through the units' own clear inputs, which the environment may assert
whenever the specification allows. Inputs not constrained by an assumption are free in every
clock.

The wrappers take this start from the proof-only module ``vn_formal_start``, which also holds the
watched index (``watch_i``, the number of the item that a wrapper follows through the unit) at its
value of the first clock. The wrappers of the output queue, the read DMA and the sequencer follow
no numbered item and tie the index to zero.

Induction proofs use k-induction with the depth k given in the tables. Some properties refer to
the unit's internal state (named "link" in the wrappers). These strengthen the induction and are
proved together with the others. A bounded proof holds only for the stated number of clocks from
reset. Every proof file has a cover task that reaches the interesting cases (full buffer, wrap,
error in mid-burst, commit paths) to show that the assumptions leave them reachable.

The cover points are written once in each wrapper, as the bits of a vector ``covers`` that the
cover task and the simulation testbench both read.

Simulation of the properties
----------------------------

Every wrapper also runs in the simulator under its own testbench in ``dv/formal/sim``, so the
concurrent form of each property is checked on long random runs as well as proved. The
testbench drives the wrapper's free inputs with constrained-random stimulus that keeps to the
proof's assumptions, and those assumptions are checked in simulation as concurrent assumptions,
so a testbench that breaks one fails. Stimulus changes its rates every few hundred clocks, so
full, empty and stalled phases all occur. Inputs that the proof holds constant for a run (the
watched index) change only at a clear or while nothing is in flight.

A run fails on any failed assertion or assumption of the wrapper or of the unit, on a cover point
of the wrapper that was never reached (the testbench counts them, since a cover statement does
not fail a run), and on a watchdog. Every testbench has a watchdog on the total clock count, and
the testbenches of the two DMAs and of the AXI4-Lite slave also fail when a record or a request
makes no progress within a bound (5,000 clocks to ``idle_o`` for the read DMA, 20,000 clocks
after the last entry for the write DMA, 200 clocks to a READY for the slave). The output queue
testbench also compares every popped entry with the data vector it came from, and requires that
every output credit is spent at least once. The write DMA testbench requires 16 outstanding
writes and a burst of 16 beats. These three cases lie beyond the depth of their cover tasks.

Some testbenches keep to rules of the specification that the proof leaves free, because the
proof holds without them while the unit's own assertions expect them. The sequencer testbench
places no commit marker after or in the clock of the record's ``snk_done_i``, since the marker
rides on a data vector. The resampler input buffer testbench raises ``grp_i.first`` on a record's
first group and sends no group after the one with ``last`` until the next clear.

``make formal-sim`` runs the testbenches alone with the seed given by ``SEED`` (1 by default).

Sequencer commit
----------------

The wrapper drives every sequencer input freely, with these assumptions from the specification
of the signals to the units: ``commit_launch_i`` only while ``commit_req_o`` is high,
``commit_exit_i`` only while a launched marker is in flight (a soft reset clear drops it),
``snk_done_i`` only while a record runs, and a marker in flight leaves no later than the
``snk_done_i`` of its record unless a soft reset runs.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Property
     - Statement
     - Unit assertion
   * - ``seq_act_takes_pend``
     - When the active set changes, it takes the pending set of the clock before.
     - ``act_changes_only_at_commit`` (in part)
   * - ``seq_act_only_at_done``, ``seq_done_loads_act``
     - The active set changes only in the clock after a commit completes, and then it equals the
       pending set.
     -
   * - ``seq_pend_only_at_accept``
     - The pending set changes only after an accepted commit, and then it equals the shadow of
       that clock.
     -
   * - ``seq_pend_stable_busy``
     - The pending set is stable while a commit is busy.
     - ``pend_stable_while_busy``
   * - ``seq_reject_busy_srst``, ``seq_reject_keeps_sets``
     - A commit during a soft reset or a busy commit is rejected. A rejected commit leaves the
       pending set unchanged and the active set unchanged, unless the busy commit completes in
       the same clock.
     -
   * - ``seq_abort_keeps_act``
     - A soft reset clear leaves the active set unchanged.
     -
   * - ``seq_req_owner``, ``seq_one_marker``
     - ``commit_req_o`` is high only while a commit is busy, a record runs and no marker has been
       placed, and at most one marker is in flight.
     - ``launched_implies_busy`` (in part)
   * - ``seq_no_start_busy``
     - No record starts while a commit is busy or a record runs.
     - ``no_start_while_busy``, ``start_only_when_idle``
   * - ``seq_busy_ends_at_exit``, ``seq_busy_ends_at_clear``, ``seq_busy_ends_direct``
     - Busy clears in the clock after the marker exits, in the clock after ``clear_o``, and in the
       clock after a busy commit without a marker finds no record running (the active set then
       takes the pending set).
     -
   * - ``seq_abort_follows_srst``, ``seq_clear_after_idle``, ``seq_clear_needs_idle``
     - A soft reset raises ``abort_o`` in the next clock, and ``clear_o`` is high exactly in the
       clock after both idle inputs have been high for two clocks under ``abort_o``.
     -

Resampler input buffer
----------------------

The buffer is proved at 64 samples with a 32-sample window, the window of the resampler, since
its depth is a parameter. The environment sends groups of at most 16 samples, never holds more
samples than the buffer depth (counting every sample sent minus every sample retired, which the
sample credits of the specification imply) and retires at most the occupancy. A read may skip
up to 4 samples only at a retired count of 0 modulo the depth, as the first vector of a held
record does. The wrapper follows one sample, chosen freely and fixed for the run, through the
buffer.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Property
     - Statement
     - Unit assertion
   * - ``rsb_conserved``
     - Samples written equal samples retired plus the occupancy plus the group still in the input
       register.
     - ``rs_buf_no_loss``
   * - ``rsb_occupancy_bound``
     - The occupancy never exceeds the depth.
     - ``rs_buf_occupancy_max``
   * - ``rsb_window_order``
     - In the window of every read, position i holds the sample retired so far plus the skip
       plus i, for every held sample and every tributary, so no sample is lost, duplicated or
       reordered.
     -
   * - ``rsb_head``
     - A read with a skip s gives on the head port the sample retired so far plus s - 1.
     -

Landing buffer FIFO
-------------------

The FIFO is proved at depths 4 and 6 (two and three RAM words) with unbounded proofs, and
covered at depth 8. The environment pushes only while ``full_o`` is low and pops only while
``empty_o`` is low. One pushed word, chosen freely, is followed to its pop. Data width does not
change the control logic, so one or two bits are enough to show ordering.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Property
     - Statement
     - Unit assertion
   * - ``fifo_count``, ``fifo_full``, ``fifo_empty_count``
     - ``count_o`` counts pushes minus pops, ``full_o`` is high exactly at DEPTH words, and
       ``empty_o`` is high when no word is held.
     - ``words_accounted``, ``count_in_range``
   * - ``fifo_order``, ``fifo_watch_popped``
     - The n-th pop returns the n-th pushed word.
     -
   * - ``fifo_first_word``
     - A word pushed into an empty FIFO is at the head in the next clock.
     -
   * - ``fifo_head_wait``
     - While a word is held, ``empty_o`` is never high for more than 3 clocks in a row.
     -

Read DMA
--------

The read DMA is proved at full size. Its landing buffer is replaced by a counting model with the
count, full and empty rules proved above, with a free head word and a free delay to the head, so
the proof covers every timing the FIFO can show. The environment is an AXI4 memory that answers
only the bursts it owes, in order, with ID 0 and any response. ``start_i`` comes only while
``idle_o`` is high and no beat is held, and ``clear_i`` only while ``idle_o`` is high. The wrapper
keeps a record model of the specification: the burst split, the beats owed, which R beats are
taken and which are discarded, and the final beat.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Property
     - Statement
     - Unit assertion
   * - ``rdma_burst_split``
     - Every AR has the address and length of Burst splitting, for the record's remaining beats.
     -
   * - ``rdma_ar_hold``, ``rdma_ar_4k``
     - AR stays valid and stable until accepted, and never crosses 4 KB.
     - ``ar_hold``, ``ar_in_4k``
   * - ``rdma_outstanding``
     - At most 16 bursts are outstanding on the bus, counting a waiting AR. Written for
       simulation and reached by the cover task, but not proved (see Results).
     - ``outstanding_bound``
   * - ``rdma_bursts_counted``
     - The unit's own count of outstanding bursts plus a waiting AR never exceeds 16.
     - ``outstanding_bound``
   * - ``rdma_room``
     - An AR is issued only when the beats owed, the waiting burst, the beat in the read register
       and the landing buffer fit in 256 beats.
     -
   * - ``rdma_no_overflow``
     - No beat is pushed into a full landing buffer.
     - ``data_never_dropped``
   * - ``rdma_rready``
     - RREADY is high from the second clock after reset.
     -
   * - ``rdma_take_pushed``, ``rdma_push_taken``
     - Every R beat the specification keeps is pushed once into the landing buffer, in order, with
       its data, ``nbytes`` and ``last``, and nothing else is pushed as data.
     -
   * - ``rdma_final_beat``, ``rdma_final_progress``
     - The final beat of an error, a stop or an empty record is pushed once, with ``err`` as
       specified and zero data, in the first clock the buffer has room.
     - ``err_beat_is_last``
   * - ``rdma_err_pulse``
     - ``rd_err_o`` pulses once per record, two clocks after the first failed R transfer.
     -
   * - ``rdma_idle``
     - ``idle_o`` is high only with the input closed, no AR waiting, no beat owed and no final
       beat pending.
     -
   * - ``rdma_no_ar_after_end``
     - No AR is issued after the failed beat or after the input ended.
     -

Descriptor queue
----------------

The queue is proved at its full depth of 8 entries with its full descriptor and record-class
payload. The environment pushes in any clock and pops only while ``empty_o`` is low. A push is
accepted when the queue held fewer than 8 entries before the clock, as the specification judges
fullness. One accepted entry, chosen freely, is followed to its pop. The overflow flag and
PUSH_STATUS are kept by the sequencer, which is not part of this proof, so the status of a dropped
push is checked as ``full_o`` in the clock of the push.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Property
     - Statement
     - Unit assertion
   * - ``dq_count``, ``dq_full_empty``
     - ``count_o`` counts accepted pushes minus pops, ``full_o`` is high exactly at 8 entries and
       ``empty_o`` exactly at none.
     - ``count_in_range``
   * - ``dq_overflow_flag``, ``dq_drop_keeps_count``
     - A push to a full queue is dropped with ``full_o`` high, and the count after it changes only
       by a pop of the same clock.
     - ``no_push_when_full``
   * - ``dq_order``, ``dq_watch_popped``
     - The n-th pop returns the n-th accepted descriptor and settings, every bit intact.
     -

AXI4-Lite slave
---------------

The host side follows the handshake rules of the AMBA AXI protocol specification: a master holds
AWVALID, WVALID and ARVALID with a stable payload until the handshake, and drives every READY
freely. The register file answers a forwarded read (``rd_valid_o``) with exactly one
``rd_done_i`` at least one clock later, and answers a write in the clock of ``wr_valid_o`` through
``wr_err_i``. The wrapper numbers the transfers of every channel and follows one write and one
read, chosen freely, from their AXI handshakes through the register file to their responses.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Property
     - Statement
     - Unit assertion
   * - ``axil_b_hold``, ``axil_r_hold``
     - BVALID and RVALID stay high with a stable response until the handshake.
     - ``b_chan_hold``, ``r_chan_hold``
   * - ``axil_b_follows_wr``, ``axil_r_follows_done``
     - BVALID rises in the clock after the register write, and RVALID in the clock after
       ``rd_done_i``, whatever BREADY and RREADY do, so a response never waits for READY.
     -
   * - ``axil_reset_quiet``
     - Every READY and VALID output is low in the first clock after reset.
     -
   * - ``axil_wr_after_aw_w``, ``axil_b_after_wr``
     - A register write happens only after both its AW and W handshakes, and a B response only
       after its register write.
     -
   * - ``axil_rd_after_ar``, ``axil_r_after_done``
     - A read is forwarded only after its AR handshake, and an R response only after the register
       file answered it.
     - ``rd_one_in_flight``, ``rd_done_expected``
   * - ``axil_owed_bound``
     - At most one B and one R response are owed and at most one read waits for the register
       file, so every request gets exactly one response.
     -
   * - ``axil_wr_order``, ``axil_b_order``, ``axil_rd_order``, ``axil_r_order``
     - The n-th register write carries the address of the n-th AW and the data and strobes of the
       n-th W, the n-th B carries the answer to the n-th write (SLVERR for ``wr_err_i``), and the
       same holds for reads, so responses come in request order.
     -

Output queue credits
--------------------

The proof counts the output credits of ingest in whole entries, because every data vector in
flight holds ``S_min`` output credits and returns them with the pop of its entry. The counter
starts at the 254 entries that ingest loads, every data vector reaching the queue charges one,
and every ``pop_credit_o`` pulse returns one. The environment sends a data vector only while the
counter is above zero, with ``nvalid`` at most 8 and below 8 only with ``eor``, and never marks a
lead-in or flush vector with ``sor``, ``eor`` or ``err``. The sink drives ``entry_ready_i``
freely. The queue's FIFO is replaced by the counting model of the read DMA proof, so the order
and content of the entries rest on the FIFO proof and on the scoreboard of the simulation
testbench, which runs the real 256-entry queue.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Property
     - Statement
     - Unit assertion
   * - ``outq_push_once``, ``outq_push_fields``
     - Every data vector, and nothing else, is pushed once, with the entry fields of the
       specification.
     - ``dropped_slot_unmarked``
   * - ``outq_fifo_count``, ``outq_valid_held``, ``outq_no_overflow``
     - The queue holds exactly the data vectors not yet popped, offers an entry only while it
       holds one, and is never full when a data vector arrives.
     - ``never_push_when_full``, ``count_bound``
   * - ``outq_credit_once``
     - ``pop_credit_o`` pulses exactly once for every pop, in the next clock.
     -
   * - ``outq_balance``
     - Credits held by ingest, entries held by the queue and a credit pulse in flight always add
       up to 254.
     -
   * - ``outq_credit_restored``
     - Two clocks after the entry with ``eor`` is popped, with the queue empty and no credit
       pulse in flight, the counter is back at its start value.
     -

Write DMA
---------

The write DMA is proved with its region buffers replaced by the counting model of the read DMA
proof, so the data and strobes packed into beats are free. The environment is an AXI4 memory
that accepts AW and W freely and returns one B, with ID 0, only for a burst whose AW and last W
beat have both been sent. ``start_i`` comes only while ``idle_o`` is high and no record is open,
``clear_i`` only while ``idle_o`` is high, and ``abort_i`` at any time. Entries arrive only while
a record is open (from ``start_i`` until the entry with ``eor`` is taken), are held until taken,
and have ``nvalid`` 8 except on the entry with ``eor``. The wrapper numbers the bursts on every
channel and follows one burst, chosen freely, from its AW to its last W beat.
The induction is closed by links to the unit's queue of issued bursts, its W output stage of two
beats and its count of outstanding writes.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Property
     - Statement
     - Unit assertion
   * - ``wdma_aw_hold``, ``wdma_w_hold``, ``wdma_aw_4k``
     - AW and W stay valid with stable payload until accepted, and no burst crosses 4 KB.
     - ``aw_hold``, ``w_hold``, ``aw_in_4k``
   * - ``wdma_bready``
     - BREADY is high from the second clock after reset.
     -
   * - ``wdma_w_after_aw``, ``wdma_w_behind``
     - W beats follow AW order. A W beat belongs to a burst whose AW was accepted or is valid in
       that clock, so W runs at most one burst ahead of the accepted AWs.
     -
   * - ``wdma_w_length``
     - The beats of every burst number exactly AWLEN + 1, with WLAST on the last one only.
     -
   * - ``wdma_outstanding``
     - At most 16 writes are outstanding, counting accepted AWs without a B and a waiting AW.
     - ``outstanding_bound``
   * - ``wdma_done``, ``wdma_idle``
     - When ``done_o`` pulses and while ``idle_o`` is high, every issued burst has all its W
       beats sent and its one B received, and no AW waits.
     -

Results
-------

``make formal`` gave the following results for the proof tasks.

.. list-table::
   :header-rows: 1
   :widths: 22 30 16 32

   * - Proof task
     - Kind
     - Result
     - Leaves out
   * - ``vn_seq:prove``
     - k-induction, k = 8
     - pass
     - Hardware reset after the first clock. Range checks of the shadow are taken from the
       unit's reject status, not recomputed.
   * - ``vn_rs_buffer:prove``
     - k-induction, k = 3
     - pass
     - Full depth of 256. The ended and error flags.
   * - ``vn_fifo_sp:prove4``, ``vn_fifo_sp:prove6``
     - unbounded (PDR)
     - pass
     - Depths above 6, whose proof did not finish within 7 minutes. Clear in mid-traffic is
       included.
   * - ``vn_rdma:prove``
     - k-induction, k = 3
     - pass
     - RLAST is left free here, because the unit counts beats itself. ``rdma_outstanding``
       (bursts counted on the bus) is therefore not proved, only the unit's own count
       (``rdma_bursts_counted``), and the unit assertion ``rlast_on_burst_end`` ties the two
       together in simulation. A bounded proof of the bus count did not reach the seventeenth AR
       (20 clocks) within 10 minutes, and an induction with a memory model of burst lengths did
       not finish in 5. ``rdma_no_ar_after_end`` is checked only in the ar_end task, and a stop
       rising in the clock after an R transfer only in the stop task. Delivery from the landing
       buffer to ``beat_o`` rests on the FIFO proof.
   * - ``vn_rdma:stop``
     - bounded, depth 8
     - pass
     - Stop in any clock. Failed on ``rdma_take_pushed`` before finding 1 was fixed.
   * - ``vn_rdma:ar_end``
     - bounded, depth 8
     - pass
     - Failed on ``rdma_no_ar_after_end`` before finding 2 was fixed.
   * - ``vn_desc_queue:prove``
     - k-induction, k = 4
     - pass
     - The overflow and reject status bits, which the sequencer keeps.
   * - ``vn_axil_slave:prove``
     - k-induction, k = 3
     - pass
     - The register decoding behind ``wr_valid_o`` and ``rd_valid_o``. Transfers are numbered
       modulo 16, which the bound of one owed response per channel makes safe.
   * - ``vn_outq:prove``
     - k-induction, k = 3
     - pass
     - Order and content of the queued entries, which rest on the FIFO proof and the simulation
       scoreboard. Credits are counted in entries, not in samples of ``S_min``.
   * - ``vn_wdma:prove``
     - k-induction, k = 4
     - pass
     - Data, strobes and addresses of the W beats (the region buffers are free). Abort is included.

Every cover task passes, so every cover point is reached within its depth. The cover depths are
12 (sequencer), 16 (resampler input buffer), 24 (read DMA, descriptor queue, output queue) and 40
(landing buffer FIFO, AXI4-Lite slave, write DMA).

The simulation runs of ``make formal-sim`` with ``SEED`` 1 gave the following.

.. list-table::
   :header-rows: 1
   :widths: 26 16 16 42

   * - Testbench
     - Clocks
     - Cover points
     - Result
   * - ``vn_seq_formal_tb``
     - 100,000
     - 7 of 7
     - pass with the assertion of finding 4 waived during a soft reset (two failures before the
       waiver)
   * - ``vn_rs_buffer_formal_tb``
     - 40,000
     - 4 of 4
     - pass
   * - ``vn_fifo_sp_formal_tb``
     - 20,000
     - 3 of 3
     - pass
   * - ``vn_rdma_formal_tb``
     - 600,000
     - 6 of 6
     - pass, 1,156 records
   * - ``vn_desc_queue_formal_tb``
     - 20,000
     - 4 of 4
     - pass
   * - ``vn_axil_slave_formal_tb``
     - 50,000
     - 5 of 5
     - pass, 12,931 writes and 3,845 reads
   * - ``vn_outq_formal_tb``
     - 200,000
     - 4 of 4
     - pass, 65,368 entries compared, every credit spent in 50,178 clocks
   * - ``vn_wdma_formal_tb``
     - 200,000
     - 5 of 5
     - pass, 189 records, 16 outstanding in 87 clocks, 1,792 bursts of 16 beats

Findings
--------

The proofs found three faults in the read DMA, all fixed in the unit since. The tasks that found
them stay in the run.

#. A beat taken just before a stop is dropped. A record of two or more beats starts, an AR is
   accepted, a good R beat is transferred in clock t and ``stop_i`` rises in clock t + 1. The
   specification discards only beats that arrive in the stop clock or later, so this beat should
   be delivered before the final beat. The unit decides one clock after the R transfer and
   discards it, so only the final beat (``err`` 1) follows.
#. An AR can be issued after the failed beat. A record of 19 beats starts at beat offset 15, so
   its bursts are 1, 16 and 2 beats long. The first AR is accepted in clock 3 and the second is
   waiting when the one beat of the first burst returns with SLVERR in clock 4. The second AR is
   accepted in clock 5, and the third AR is loaded in the same clock and valid in clock 6,
   although no AR may be issued after the failed beat. The extra burst is read and discarded,
   and ``idle_o`` waits for it, so no data is corrupted.
#. The unit assertion ``landing_covers_reads`` (beats pending plus landing buffer count at most
   256) is stricter than the design needs. With 16 bursts of 16 beats outstanding and an empty
   buffer, a stop pushes the final beat, and the sum reaches 257 although every later beat is
   discarded. The cover point ``cover_final_on_full_reserve`` reaches this state in 20 clocks, so
   the assertion fired in simulation. It now applies the bound only while the input is open, and
   the proof uses the bound 256 plus one final beat.

The simulation of the properties found two more problems, both fixed since.

4. The sequencer's own assertion ``launched_commit_exits_first`` (a record that ends with a
   marker in flight sees ``commit_exit_i`` in that clock) is stricter than the specification.
   A record runs with a commit busy and its marker placed, a soft reset starts, and
   ``snk_done_i`` arrives while ``abort_o`` is high and the marker has not left the last unit.
   The specification ignores ``snk_done_i`` during a soft reset, apart from ending
   STATUS.RUNNING, and aborts such a commit at ``clear_o``, so no assertion should fire. The
   assertion fires (first at clock 25,167 of the sequencer testbench with ``SEED`` 1), while
   every property of the wrapper holds. The assertion is now waived while the soft reset runs,
   and the sequencer testbench passes.
5. The credit bound of the resampler input buffer wrapper cast the difference of two 8-bit
   tallies to 32 bits, which widened the operands before the subtraction. Once the tallies
   wrapped, the bound read as a huge number and the environment could send no more groups, so
   the earlier proof held no group after 256 samples. The testbench broke the assumption at the
   first wrap. The difference is now taken modulo the tally, and the proof still passes.

Running
-------

``make formal`` runs the proof tasks in parallel in ``build/formal``, then the simulation
testbenches, and fails when any task fails, errors or ends undecided, or when any testbench fails.
It took 532 seconds on 2 cores of a loaded machine, of which the testbenches took about 5
seconds. Each task leaves its log and counterexample traces in its own folder there, and
each testbench its log in ``build/formal/sim``.
