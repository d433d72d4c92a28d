Record control
--------------

The host stages a descriptor and the record-class settings, pushes them into an 8-entry queue,
and the sequencer starts one record at a time from the head of the queue. Block-class settings
are changed separately by a commit, which takes effect either at the start of the next record or
on a block boundary inside the running record. Cycle counts below are in clocks of ``clk_i``.

Record lifecycle
~~~~~~~~~~~~~~~~

A write of 1 to DESC_PUSH.PUSH copies DESC_SRC to DESC_FLAGS and every record-class shadow
register into the tail of the queue. Later writes to those registers never change a queued or
running record.

A record starts when all of the following hold in one cycle:

- the queue holds at least one entry,
- no record is running (the previous record's output is complete),
- the queue is not halted (INT_STATUS.RD_ERR and INT_STATUS.WR_ERR are both clear),
- no soft reset is running or being requested in that cycle,
- no commit is busy.

In the next cycle ``rec_start_o`` is high for one cycle, the head entry is removed, and
``rec_desc_o`` and ``rec_cfg_o`` carry the record's descriptor and record-class settings. They
hold these values until the next record starts. The record completes in the cycle in which the
output side reports ``snk_done_i`` (the record's last result has been written in the memory build
or sent in the stream build). A record whose input was ended by a read error or by ``src_stop_o``
completes only once ``snk_done_i`` has been seen and ``src_idle_i`` is high, so bursts still
arriving after the error are drained before the next record can start. STATUS.RUNNING is set
from the start through that cycle. Records therefore never overlap. A record can start at the
earliest two cycles after the push that queued it, and two cycles after the previous record
completed.

When a record completes, REC_STATUS takes the error flags seen during the record, REC_COUNT is
incremented and, if the descriptor has IRQ_ON_DONE set, INT_STATUS.REC_DONE is set. A record that
ends in error completes in the same way, because the output side still reports ``snk_done_i``.

Descriptor queue
~~~~~~~~~~~~~~~~

The queue holds 8 entries and keeps push order. A push is checked in the cycle it is written.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Condition
     - Outcome
   * - A soft reset is running
     - Dropped. PUSH_STATUS records REJ_SRST and INT_STATUS.DESC_REJECT is set.
   * - A value is out of range (see the register map)
     - Dropped. PUSH_STATUS records every failing check and INT_STATUS.DESC_REJECT is set.
   * - The queue holds 8 entries
     - Dropped. INT_STATUS.QUEUE_OVERFLOW is set and PUSH_STATUS is unchanged.
   * - Otherwise
     - Queued. STATUS.QUEUE_COUNT increases by one.

Fullness is judged on the count before the cycle, so a push to a full queue overflows even when a
record start removes an entry in the same cycle. INT_STATUS.QUEUE_EMPTY is set when a record
start takes the last entry and no push is queued in the same cycle.

Block-class commit
~~~~~~~~~~~~~~~~~~

The block-class registers exist three times. The host writes the shadow at any time, and a write
to it never affects the datapath by itself. A write of 1 to CTRL.COMMIT requests a commit, which
is rejected, with INT_STATUS.COMMIT_REJECT set and the causes in COMMIT_STATUS, when a soft reset
is running (REJ_SRST), when a commit is already busy (REJ_BUSY), or when a shadow value is out of
range (the REJ bit of every failing field). Only the first of these three cases that applies is
recorded. A rejected commit changes neither the pending nor the
active copy, and a commit that is already busy continues unchanged.

An accepted commit copies the shadow into the pending copy and sets STATUS.COMMIT_BUSY. The
pending copy (``blk_pend_o``) is stable while the commit is busy. What follows depends on whether
a record is running in the next cycle.

- No record running: the pending copy is copied into the active copy (``blk_act_o``) in that
  cycle, busy clears, COMMIT_STATUS.DIRECT is set, COMMIT_VIDX is set to 0xFFFFFFFF and
  INT_STATUS.COMMIT_DONE is set. The next record starts with the new set. The same happens
  in the cycle after a record completes when a commit is busy and its marker has not been placed.
- A record running: ``commit_req_o`` is high until the resampler answers with
  ``commit_launch_i``, when it has placed the commit marker on the first data vector that starts
  a block of 2**BLOCK_LOG2 vectors (block boundaries are counted from the record's first vector).
  COMMIT_VIDX then holds ``commit_vidx_i``, the index of the marked vector within the record
  counted from 0, and STATUS.COMMIT_LAUNCHED is set. Every unit switches to the pending copy on
  the marked vector. When the marker leaves the last unit (``commit_exit_i``) the active copy
  takes the pending copy, busy clears, COMMIT_STATUS.DIRECT is cleared and INT_STATUS.COMMIT_DONE
  is set.

Because a record never starts while a commit is busy, every record starts with a complete set:
the active copy at its start, or the pending copy when the marker is placed on its first vector.
BLK_FILTER.COEF_LOAD acts only through a marker. A commit applied between records loads no
coefficients, and a record that must start from the host coefficients uses COEF_INIT 2 in its
descriptor.

Errors
~~~~~~

The source and the sink report errors of the running record as one-cycle pulses.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Pulse
     - Outcome
   * - ``src_rd_err_i``
     - REC_STATUS.RD_ERR for the record and INT_STATUS.RD_ERR. The source ends the record's input
       itself. The record completes with ``snk_done_i`` and the queue then halts.
   * - ``snk_wr_err_i``
     - REC_STATUS.WR_ERR for the record and INT_STATUS.WR_ERR. ``src_stop_o`` (STATUS.SRC_STOP)
       is high from the next cycle until the record completes, so the source ends the input
       early. The queue halts after the record completes.
   * - ``src_len_err_i``
     - REC_STATUS.LEN_ERR for the record and INT_STATUS.LEN_ERR. The queue does not halt,
       because the record is complete and correctly framed at the end that the source chose.

A halted queue starts no record while INT_STATUS.RD_ERR or INT_STATUS.WR_ERR is set. Clearing
both bits resumes it. Soft reset keeps the status bits, so the queue remains halted after a soft
reset until the host clears them. Pulses that arrive while no record is running, or while a soft
reset runs, are ignored.

Soft reset
~~~~~~~~~~

A write of 1 to CTRL.SOFT_RESET starts a soft reset, and a second write while it runs is ignored.
From the next cycle ``abort_o`` is high and STATUS.SRST_BUSY and CTRL.SOFT_RESET read as 1. The
bus units complete or discard their outstanding transfers and accept no new input. When
``src_idle_i`` and ``snk_idle_i`` have both been high for two consecutive cycles under
``abort_o``, ``clear_o`` is high for one cycle, in the cycle after the second. ``abort_o`` falls in the cycle after it and
INT_STATUS.SRST_DONE is set.

``clear_o`` returns the sequencer, the queue, the datapath and the output path to their reset
state. The queue is emptied, ``rec_desc_o`` and ``rec_cfg_o`` return to zero, ``src_stop_o``
falls, and the running record is abandoned. It sets no REC_DONE, REC_STATUS or REC_COUNT, and
pulses from it during the soft reset are ignored. A commit that is still busy at ``clear_o`` is
aborted. Busy clears, INT_STATUS.COMMIT_ABORT is set, and the active copy stays at the last
completed commit. The pending copy keeps the aborted values and can be read. A commit whose
marker leaves the last unit before ``clear_o`` completes normally.

The register file is not affected by soft reset. Every shadow, staging, enable and status
register, the host coefficients, BLOCK_LOG2, COMMIT_STATUS, COMMIT_VIDX, REC_STATUS, REC_COUNT,
PUSH_STATUS and the counter latches keep their values.

Hardware reset
~~~~~~~~~~~~~~

``rst_ni`` resets every register to the value in the register map, including the three
block-class copies. While it is asserted, and in the first cycle after its synchronized release,
the AXI4-Lite READY and VALID outputs are low, as are ``rec_start_o``, ``abort_o``, ``clear_o``,
``src_stop_o``, ``commit_req_o`` and ``irq_o``. An address or data presented in that first cycle
is accepted in the next.

Interrupts
~~~~~~~~~~

Every event sets its INT_STATUS bit at the end of the cycle in which it occurs, and ``irq_o``
follows in the next cycle if the bit is enabled. ``irq_o`` is a level, high while
INT_STATUS AND INT_ENABLE is not zero, and falls in the cycle after the host clears the last
enabled bit or disables it.

Register access
~~~~~~~~~~~~~~~

A write is performed in the cycle after both its address and its data have been accepted, or
once the previous write response has been accepted, and BVALID rises in the following cycle. One
write is handled at a time, so AWREADY and WREADY are low from the cycle after an acceptance
through the cycle in which the write is performed. A read samples the
registers two cycles after its address is accepted, and RVALID rises in the cycle after that. A
read of a readout window is sent to its unit in that cycle instead, and RVALID rises in the cycle
after the answer, at most 17 cycles later. One read is in flight at a time, and ARREADY stays low
until its data has been accepted. Reads and writes run independently.

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - A read and a write reach the same register in one cycle
     - The read returns the value before the write.
   * - An event and a host W1C clear of the same INT_STATUS bit in one cycle
     - The bit stays set.
   * - A push in the cycle a record start removes an entry
     - The push is judged on the count before the cycle, and a record start never takes an entry
       pushed in the same cycle.
   * - COMMIT while a commit is busy
     - Rejected with REJ_BUSY. The busy commit continues.
   * - A host write to the block-class shadow while a commit is busy
     - Stored in the shadow only. It is used by the next accepted COMMIT.
   * - COMMIT in the cycle a record completes
     - Applied between records in the next cycle, before the next record can start.
   * - COMMIT in the cycle a record starts
     - Handled as a commit during that record. The marker can be placed on the record's first
       vector.
   * - COMMIT and SOFT_RESET in one write
     - The commit is handled first. It is applied at once if no record is running. Otherwise it
       is aborted at ``clear_o`` unless its marker leaves the last unit first.
   * - COMMIT or a push while a soft reset runs
     - Rejected with REJ_SRST.
   * - A write to MIMO_COEF or BFLY_COEF while a record with COEF_INIT 2 runs, or while a commit
       with COEF_LOAD is busy
     - SLVERR, and the coefficient is unchanged.
   * - An error pulse in the cycle of ``snk_done_i``
     - Counted for the completing record and halts the queue if it is a bus error.
   * - The host clears RD_ERR or WR_ERR while a new error is reported
     - The bit stays set and the queue stays halted.
   * - A LO read of a 48-bit counter between another LO read and its HI read
     - A different counter's LO read does no harm. A second LO read of the same counter replaces
       its latch.
   * - ``snk_done_i`` or an error pulse while a soft reset runs
     - Ignored, apart from ending STATUS.RUNNING.

Signals to the units
~~~~~~~~~~~~~~~~~~~~

The controller meets the rest of the block on these signals. Pulses are one cycle long.

.. list-table::
   :header-rows: 1
   :widths: 24 8 68

   * - Signal
     - Dir
     - Rule
   * - ``rec_start_o``
     - out
     - Pulse that starts a record. ``rec_desc_o`` and ``rec_cfg_o`` are valid from this cycle.
   * - ``blk_pend_o``, ``blk_act_o``
     - out
     - Pending and active block-class sets. The pending set is stable while a commit is busy.
   * - ``block_log2_o``
     - out
     - BLOCK_LOG2, changed by the host at any time.
   * - ``mimo_coef_o``, ``bfly_coef_o``
     - out
     - Host coefficients. Host writes are refused while the units may load them (see the
       windows in the register map).
   * - ``src_stop_o``
     - out
     - Level. The source ends the record's input as if its data had run out.
   * - ``abort_o``
     - out
     - Level during a soft reset, through the ``clear_o`` cycle.
   * - ``clear_o``
     - out
     - Pulse that returns the sequencer, datapath and output path to reset state.
   * - ``src_rd_err_i``, ``src_len_err_i``, ``snk_wr_err_i``
     - in
     - Error pulses of the running record.
   * - ``snk_done_i``
     - in
     - Pulse when the running record's output is complete. Exactly one per record, errors
       included.
   * - ``src_idle_i``, ``snk_idle_i``
     - in
     - Level, high when the unit has no bus transfer outstanding and will start none. Must fall
       no later than the cycle after ``rec_start_o`` when the unit takes up the record.
   * - ``commit_req_o``
     - out
     - Level while a busy commit waits for its marker during a record.
   * - ``commit_launch_i``, ``commit_vidx_i``
     - in
     - Pulse when the marker is placed, only while ``commit_req_o`` is high, with the index of
       the marked vector.
   * - ``commit_exit_i``
     - in
     - Pulse when the marked vector leaves the last unit.
   * - ``coef_snap_req_o``, ``snap_trigger_o``, ``stats_clear_o``
     - out
     - Pulses of CTRL.COEF_SNAP, CTRL.SNAP_TRIGGER and CTRL.STATS_CLEAR, in the cycle the write is
       performed.
   * - ``win_req_o``
     - out
     - Read of a readout window, a one-cycle request with the window and the word index in it.
   * - ``adapt_win_rsp_i``, ``stats_win_rsp_i``
     - in
     - Answers to ``win_req_o``, one cycle each, 1 to 16 cycles after the request, from the unit
       that owns the window. ``err`` gives SLVERR. A unit drives zero when it does not answer.
   * - ``loop_stat_i``, ``adapt_stat_i``, ``stats_stat_i``, ``stats_clearing_i``
     - in
     - Readback of the loops, the adaptation engine and the statistics unit.
   * - ``dp_irq_i``
     - in
     - Event pulses for INT_STATUS bits 16 to 23.
