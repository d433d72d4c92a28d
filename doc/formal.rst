Formal proofs
=============

Four units carry formal proofs: the read DMA (``vn_rdma``) for its beat accounting, the flop and
RAM FIFO behind its landing buffer (``vn_fifo_sp``), the resampler input buffer
(``vn_rs_buffer``) for nothing lost or duplicated, and the sequencer (``vn_seq``) for the
shadow-register commit. Each proof is a small wrapper module in ``dv/formal`` that instantiates
the unit, models its environment as the specification states it, and checks the properties
below. ``make formal`` runs every proof task and prints its kind, depth and result.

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

Induction proofs use k-induction with the depth k given in the tables. Some properties refer to
the unit's internal state (named "link" in the wrappers). These strengthen the induction and are
proved together with the others. A bounded proof holds only for the stated number of clocks from
reset. Every proof file has a cover task that reaches the interesting cases (full buffer, wrap,
error in mid-burst, commit paths) to show that the assumptions leave them reachable.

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
sample credits of the specification imply) and retires at most the occupancy. The wrapper
follows one sample, chosen freely and fixed for the run, through the buffer.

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
     - In the window of every read, position i holds the sample retired so far plus i, for every
       held sample and every tributary, so no sample is lost, duplicated or reordered.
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

Results
-------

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

Every cover task passes, so every cover point is reached within its depth.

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

Running
-------

``make formal`` runs the tasks in parallel in ``build/formal`` and fails when any task fails,
errors or ends undecided. It takes about 3 minutes on 8 cores. Each task leaves its log and
counterexample traces in its own folder there.
