Registers
---------

The host reaches the block through a 32-bit AXI4-Lite slave with a 20-bit byte address. Every
register is one aligned 32-bit word, and address bits 1:0 are ignored. The write and the write
address can arrive in either order, and a read and a write can be in progress together. Byte
strobes are honoured on every storage register and on every bit that triggers an action, so a bit
is written only when its byte lane is strobed. An access to an address that is not listed below
answers SLVERR, and a write answered SLVERR changes nothing. A write to a read-only register or
window is ignored and answers OKAY. Reserved bits read as zero and ignore writes.

The access types are the following.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Type
     - Meaning
   * - RW
     - Storage. Reads return the last value written.
   * - RO
     - Read only. Writes are ignored.
   * - W1C
     - Read the status. Writing 1 clears a bit, writing 0 leaves it. When an event sets a bit in
       the same cycle as the host clears it, the bit stays set.
   * - W1A
     - Writing 1 starts an action. The read value is given per field.

Control and status
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 14 50

   * - Address
     - Name
     - Type
     - Reset
     - Fields
   * - 0x00000
     - ID
     - RO
     - 0x564E4551
     - Block identification (ASCII "VNEQ").
   * - 0x00004
     - CTRL
     - W1A
     - 0x00000000
     - Bit 0 COMMIT requests a block-class commit. Bit 1 SOFT_RESET starts a soft reset and reads
       as 1 while the soft reset runs. Bit 2 COEF_SNAP takes a snapshot of the coefficient
       registers for the readout windows. Bit 3 SNAP_TRIGGER is the host trigger of the statistics
       snapshot. Bit 4 STATS_CLEAR clears the statistics accumulators, the histograms and the
       snapshot. Bits 0, 2, 3 and 4 read as 0.
   * - 0x00008
     - STATUS
     - RO
     - 0x00002000
     - Bit 0 RUNNING (a record has started and its output is not complete). Bit 1 SRST_BUSY.
       Bit 2 HALTED (the queue is halted by a bus error). Bit 3 COMMIT_BUSY. Bit 4
       COMMIT_LAUNCHED (the commit marker has been placed and has not left the last unit).
       Bit 5 SRC_STOP (the source is told to end the record's input). Bits 11:8 QUEUE_COUNT
       (0 to 8). Bit 12 QUEUE_FULL. Bit 13 QUEUE_EMPTY.
   * - 0x0000C
     - BLOCK_LOG2
     - RW
     - 0x00000000
     - Bits 3:0 give the block length of 2**BLOCK_LOG2 vectors at whose boundaries a commit
       marker can be placed. It takes effect at once and is not block-class.
   * - 0x00010
     - INT_STATUS
     - W1C
     - 0x00000000
     - Interrupt status, bits as in the interrupt table.
   * - 0x00014
     - INT_ENABLE
     - RW
     - 0x00000000
     - Interrupt enable, bits as in the interrupt table. Bits 10:0 and 24:16 are storage.
   * - 0x00020
     - COMMIT_STATUS
     - RO
     - 0x00000000
     - Bit 0 DIRECT (the last completed commit was applied between records). Bits 16:8 give the
       causes of the last rejected commit: 8 REJ_BUSY, 9 REJ_SRST, 10 REJ_MIMO_TAPS,
       11 REJ_BFLY_TAPS, 12 REJ_BPS_WINDOW, 13 REJ_ADAPT_MODE, 14 REJ_ADAPT_INTERVAL, 15 REJ_ACQ,
       16 REJ_TIMING_PULL.
   * - 0x00024
     - COMMIT_VIDX
     - RO
     - 0x00000000
     - Vector index within the record of the vector that carried the last launched commit
       marker. A commit applied between records sets 0xFFFFFFFF.
   * - 0x00028
     - REC_STATUS
     - RO
     - 0x00000000
     - Flags of the last completed record: bit 0 RD_ERR, bit 1 WR_ERR, bit 2 LEN_ERR.
   * - 0x0002C
     - REC_COUNT
     - RO
     - 0x00000000
     - Records completed since hardware reset, modulo 2**32.
   * - 0x00030
     - PUSH_STATUS
     - RO
     - 0x00000000
     - Causes of the last rejected push: bit 0 REJ_SRST, 1 REJ_LENGTH, 2 REJ_ALIGN,
       3 REJ_COEF_INIT, 4 REJ_RATIO, 5 REJ_ADC_BITS, 6 REJ_DESKEW, 7 REJ_MODULATION.

Interrupts
~~~~~~~~~~

INT_STATUS and INT_ENABLE share one bit layout, and ``irq_o`` is high while any bit is set in
both. A status bit is set by its event whatever the enable. Bits 16 to 22 come from the
statistics unit, which watches the data vectors at the output of the decision unit (see
Statistics), and bits 23 and 24 from the adaptation engine.

.. list-table::
   :header-rows: 1
   :widths: 8 20 72

   * - Bit
     - Name
     - Event
   * - 0
     - REC_DONE
     - A record whose descriptor has IRQ_ON_DONE set has completed its output.
   * - 1
     - QUEUE_EMPTY
     - A record start took the last queued descriptor.
   * - 2
     - RD_ERR
     - The source reported a read error. The queue halts while this bit is set.
   * - 3
     - WR_ERR
     - The sink reported a write error. The queue halts while this bit is set.
   * - 4
     - LEN_ERR
     - The source reported a length mismatch against the descriptor.
   * - 5
     - QUEUE_OVERFLOW
     - A push found the queue full and was dropped.
   * - 6
     - DESC_REJECT
     - A push was dropped because a value was out of range or a soft reset was running.
   * - 7
     - COMMIT_DONE
     - The active block-class set took the pending set.
   * - 8
     - COMMIT_REJECT
     - A COMMIT request was rejected (causes in COMMIT_STATUS).
   * - 9
     - COMMIT_ABORT
     - A soft reset ended a commit in flight.
   * - 10
     - SRST_DONE
     - A soft reset has finished.
   * - 16, 17
     - PRBS_LOCK_X, PRBS_LOCK_Y
     - The PRBS checker of the polarization locked. A data vector has its lock flag set and the
       previous data vector of the record had it clear.
   * - 18, 19
     - PRBS_LOSS_X, PRBS_LOSS_Y
     - The PRBS checker of the polarization lost lock. A data vector has its lock flag clear and
       the previous data vector of the record had it set.
   * - 20, 21
     - SLIP_X, SLIP_Y
     - A data vector has a cycle-slip flag of the polarization on a valid slot.
   * - 22
     - SNAP_DONE
     - The statistics snapshot has stored its 4,096 symbols.
   * - 23
     - GUARD
     - The center-tap determinant monitor of the adaptation engine fired.
   * - 24
     - ACQ_FAIL
     - The acquisition controller ended its last attempt without lock (see Adaptation).

Descriptor staging
~~~~~~~~~~~~~~~~~~

Every staging register is RW with reset value zero. A push copies the staging registers and the
record-class shadow into a new queue entry. Addresses are byte addresses, so SRC, DST_SYM and
DST_DEC must have bits 5:0 zero.

.. list-table::
   :header-rows: 1
   :widths: 10 20 8 62

   * - Address
     - Name
     - Type
     - Fields
   * - 0x00100
     - DESC_SRC_LO
     - RW
     - Source address bits 31:0 (memory build).
   * - 0x00104
     - DESC_SRC_HI
     - RW
     - Bits 7:0 are source address bits 39:32.
   * - 0x00108
     - DESC_LENGTH
     - RW
     - Record length in bytes (expected packet length in the stream build).
   * - 0x0010C
     - DESC_DST_SYM_LO
     - RW
     - Symbol region address bits 31:0 (memory build).
   * - 0x00110
     - DESC_DST_SYM_HI
     - RW
     - Bits 7:0 are symbol region address bits 39:32.
   * - 0x00114
     - DESC_DST_DEC_LO
     - RW
     - Decision region address bits 31:0 (memory build).
   * - 0x00118
     - DESC_DST_DEC_HI
     - RW
     - Bits 7:0 are decision region address bits 39:32.
   * - 0x0011C
     - DESC_FLAGS
     - RW
     - Bits 1:0 COEF_INIT (0 keep, 1 center taps, 2 host coefficients). Bit 4 IRQ_ON_DONE.
   * - 0x00120
     - DESC_PUSH
     - W1A
     - Bit 0 PUSH queues the staged descriptor. Reads as zero.

Record-class shadow
~~~~~~~~~~~~~~~~~~~

These registers are copied into the queue entry at push and reach the datapath when that record
starts. Writing them never affects a queued or running record.

.. list-table::
   :header-rows: 1
   :widths: 10 20 8 14 48

   * - Address
     - Name
     - Type
     - Reset
     - Fields
   * - 0x00200
     - REC_RATIO
     - RW
     - 0x10000000
     - Input samples per output sample, unsigned with 28 fraction bits (half the oversampling
       ratio). The reset value is 2 samples per symbol.
   * - 0x00204
     - REC_FORMAT
     - RW
     - 0x00000080
     - Bit 0 PACK (0 8-bit, 1 16-bit containers). Bits 7:4 ADC_BITS. Bits 9:8 MODULATION
       (0 QPSK, 1 16-QAM, 2 64-QAM). Bits 13:12 PRBS_X and 15:14 PRBS_Y (0 PRBS7, 1 PRBS15,
       2 PRBS23, 3 PRBS31).
   * - 0x00208
     - REC_DESKEW
     - RW
     - 0x00000000
     - One signed byte of integer deskew in samples per tributary: bits 7:0 XI, 15:8 XQ,
       23:16 YI, 31:24 YQ.
   * - 0x0020C
     - REC_DC_CTRL
     - RW
     - 0x00000000
     - Bit 0 ENABLE, bit 1 FREEZE, bits 7:4 SHIFT of DC removal.
   * - 0x00210
     - REC_DC_PRESET0
     - RW
     - 0x00000000
     - DC preset, bits 15:0 XI and 31:16 XQ.
   * - 0x00214
     - REC_DC_PRESET1
     - RW
     - 0x00000000
     - DC preset, bits 15:0 YI and 31:16 YQ.
   * - 0x00218
     - REC_GAIN_CTRL
     - RW
     - 0x00000000
     - Bit 0 ENABLE, bit 1 PER_TRIB, bit 2 FREEZE, bits 7:4 SHIFT, bits 31:16 TARGET of gain
       normalization.
   * - 0x0021C
     - REC_GAIN_PRESET0
     - RW
     - 0x00000000
     - Gain preset, bits 15:0 XI and 31:16 XQ.
   * - 0x00220
     - REC_GAIN_PRESET1
     - RW
     - 0x00000000
     - Gain preset, bits 15:0 YI and 31:16 YQ.

A push is rejected when any of the following holds: DESC_LENGTH is zero or not a whole number of
time instants (a multiple of 4 bytes with 8-bit packing, of 8 bytes with 16-bit packing), an
address has bits 5:0 set, COEF_INIT is 3, REC_RATIO is outside 0x0A000000 to 0x40000000 (1.25 to
8 samples per symbol), ADC_BITS is outside 6 to 10, a deskew byte is outside -64 to +64, or
MODULATION is 3.

Block-class registers
~~~~~~~~~~~~~~~~~~~~~

The block-class set has three copies with one word layout. The host writes the shadow at 0x00300.
The pending copy at 0x00340 holds the set taken by the last accepted COMMIT, and the active copy
at 0x00380 holds the set the datapath starts every record with. Pending and active are RO. Words
at offsets 0x40 and above sit in a second bank, 0x400 above the offset (shadow 0x00700, pending
0x00740, active 0x00780). The reset value of every copy is the one in the table. The reset values
of the acquisition settings are those recommended for QPSK and 16-QAM records (see Adaptation for
the 64-QAM values).

.. list-table::
   :header-rows: 1
   :widths: 10 20 14 56

   * - Offset
     - Name
     - Reset
     - Fields
   * - 0x00
     - BLK_TIMING
     - 0x00000000
     - Bit 0 CLOSED (timing loop closed), bits 12:8 KP_SHIFT, bits 20:16 KI_SHIFT.
   * - 0x04
     - BLK_TIMING_CLAMP
     - 0x00000000
     - Bits 15:0 CLAMP of the timing loop.
   * - 0x08
     - BLK_FILTER
     - 0x00001F0F
     - Bits 3:0 MIMO_TAPS, bits 12:8 BFLY_TAPS, bit 16 COEF_LOAD (load the host coefficients at
       the commit marker).
   * - 0x0C
     - BLK_FOE
     - 0x00080101
     - Bits 1:0 MODE (0 open, 1 staged, 2 coarse estimate, 3 fine tracking), bits 12:8
       TRACK_SHIFT (gain shift of fine tracking), bits 19:16 BLOCK_LOG2 (frequency block of
       2**BLOCK_LOG2 vectors, at least 16).
   * - 0x10
     - BLK_FOE_FREQ
     - 0x00000000
     - Frequency word of the derotation NCO (a full turn is 2**32).
   * - 0x14
     - BLK_BPS
     - 0x00002102
     - Bits 1:0 PHASES (0 8, 1 16, 2 32, 3 64 test phases), bits 14:8 WINDOW in symbols.
   * - 0x18
     - BLK_ADAPT
     - 0x00000100
     - Bits 2:0 MODE (0 frozen, 1 CMA, 2 radius-directed, 3 decision-directed, 4 automatic),
       bit 4 MIMO_FROZEN, bit 5 GUARD_REARM, bits 15:8 INTERVAL in vectors.
   * - 0x1C
     - BLK_ADAPT_MU
     - 0x04020702
     - Step-size shifts: bits 4:0 CMA, bits 12:8 DD, bits 20:16 MIMO (blind stages), bits 28:24
       RDE.
   * - 0x20
     - BLK_ADAPT_UPD0
     - 0x00A0003C
     - Update counts: bits 15:0 GUARD, bits 31:16 CMA (update limit of the blind CMA stage).
   * - 0x24
     - BLK_ADAPT_UPD1
     - 0x00000000
     - Update count: bits 15:0 RDE (update limit of the radius-directed stage, 0 skips it).
   * - 0x28
     - BLK_STATS
     - 0x00000000
     - Bit 0 HIST_RUN, bit 1 SNAP_ARM, bits 5:4 SNAP_TRIG (0 record start, 1 cycle slip,
       2 loss of lock, 3 host trigger).
   * - 0x2C
     - BLK_ADAPT_DET
     - 0x00000000
     - Bits 15:0 THRESH of the center-tap determinant monitor.
   * - 0x30
     - BLK_ACQ
     - 0x08052507
     - Bits 4:0 ACQ_BFLY_TAPS (butterfly taps in the blind and frequency stages), bits 11:8
       ACQ_MIMO_TAPS (adapting MIMO taps in those stages), bit 12 ACQ_MIMO_CROSS (MIMO cross
       filters adapt in those stages), bit 13 DD_MIMO_CROSS (the same in the decision-directed
       stage), bits 19:16 ATTEMPTS, bits 27:24 MEASURE_UPDATES.
   * - 0x34
     - BLK_ACQ_THRESH
     - 0x00000000
     - Bits 15:0 CMA and bits 31:16 RDE stage thresholds (0 never passes).
   * - 0x38
     - BLK_ACQ_EYE
     - 0x000C0000
     - Bits 15:0 EYE_THRESH of the frequency stage (0 never passes), bits 23:16 FOE_BLOCKS
       (block limit of the frequency stage).
   * - 0x3C
     - BLK_ACQ_MU
     - 0x04030707
     - Step-size shifts: bits 4:0 DA (both polarizations data-aided), bits 12:8 MIMO_DD, bits 20:16
       CMA_STEP1, bits 28:24 CMA_STEP2.
   * - 0x40
     - BLK_ACQ_STEPS
     - 0x00000000
     - Bits 15:0 CMA_STEP1 and bits 31:16 CMA_STEP2, the blind update counts from which the CMA
       step shifts of BLK_ACQ_MU apply (0 never).
   * - 0x44
     - BLK_ACQ_INIT
     - 0x00444688
     - Initial butterfly state of attempt a in bits 3a+2:3a (0 identity, 1 rotation, 2 circular,
       3 rotation minus, 4 circular minus).
   * - 0x48
     - BLK_FOE_ALIAS
     - 0x028F5C29
     - Alias margin of the frequency stage (a full turn per symbol is 2**32).
   * - 0x4C
     - BLK_ADAPT_LOCK
     - 0x000000C8
     - Bits 15:0 LOCK_UPDATES, the updates of the decision-directed stage within which both
       polarizations must lock.
   * - 0x50
     - BLK_TIMING_PULL
     - 0x260C0406
     - Bits 3:0 SUB_LOG2 (pull-in sub-block of 2**SUB_LOG2 vectors), bits 11:8 LAG, bits 19:16
       BLOCKS, bits 27:24 SMOOTH_SHIFT, bit 28 DIAGONAL, bit 29 PULL_ENABLE.
   * - 0x54
     - BLK_TIMING_TARGET
     - 0x80008000
     - Bits 15:0 TARGET, bits 20:16 RAMP_SHIFT of the timing loop, bit 31 HOLD (timing target
       held at the handover rather than walked to TARGET, see Resampler and timing). TARGET acts
       from 0x4000 to 0xC000, and a value outside acts as the nearer of the two.
   * - 0x58
     - BLK_CAL
     - 0x081872A0
     - First-stage calibration (see Adaptation): bit 0 ENABLE, bit 1 HOLD (first stage held in
       the blind and frequency stages), bits 7:4 TONE_LOG2 (tone block of
       2**TONE_LOG2 vectors), bits 11:8 TONE_BLOCKS, bits 15:12 IQ_LOG2 (imbalance block of
       2**IQ_LOG2 vectors), bits 19:16 IQ_BLOCKS, bits 22:20 IQ_SHIFT, bits 31:24 TONE_MIN
       (weak-tone strength in units of 2**-12).
   * - 0x5C
     - BLK_CAL_ALIAS
     - 0x06670033
     - Bits 7:0 ALIAS_SKEW (read skew beyond which a second candidate exists, in units of 1/256
       symbol), bits 31:16 ALIAS_EYE (measure threshold below which a lock timeout advances the
       alias schedule, in the units of EYE_THRESH, 0 never). The reset value of ALIAS_EYE is half
       a squared level unit for 16-QAM, ``0.5 * 916**2 / 2**8``.
   * - 0x60
     - BLK_ACQ_BLIND
     - 0x00006000
     - Bits 7:0 INTERVAL of the blind stages in vectors (0 takes BLK_ADAPT.INTERVAL), bits 15:8
       DELAY of the blind stages in vectors (96, or 32 for the short blind loop, see
       Adaptation).

A COMMIT is rejected when MIMO_TAPS is not odd in 1 to 15, BFLY_TAPS is not odd in 3 to 31,
WINDOW is not odd in 9 to 65, MODE is above 4, INTERVAL is zero (REJ_ADAPT_INTERVAL),
ACQ_BFLY_TAPS is not odd in 3 to 31, ACQ_MIMO_TAPS is not odd, ATTEMPTS is outside 1 to 8 or
MEASURE_UPDATES is zero (REJ_ACQ), or LAG is zero or not below BLOCKS, or BLOCKS is above 12
(REJ_TIMING_PULL). A COMMIT is also rejected when TONE_LOG2 is outside 6 to 12, TONE_BLOCKS is
zero or IQ_LOG2 is outside 4 to 10 (REJ_ACQ).

The blind DELAY and INTERVAL of BLK_ACQ_BLIND are checked together (REJ_ADAPT_INTERVAL). A
COMMIT is rejected when DELAY is neither 96 nor 32, when DELAY is 96 and INTERVAL is neither 0
nor at least 88, when DELAY is 32 and INTERVAL is neither 0 nor at least 8, and when DELAY is 32
with MODE 4 while MIMO_FROZEN is clear and ENABLE and HOLD of BLK_CAL are
not both set. Offsets 0x64 to 0x7C of each
copy (0x00724 to 0x0073C of the shadow's second bank) answer SLVERR.

Estimates and loops
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 20 8 62

   * - Address
     - Name
     - Type
     - Fields
   * - 0x00400
     - DC_EST0
     - RO
     - DC estimate, bits 15:0 XI and 31:16 XQ.
   * - 0x00404
     - DC_EST1
     - RO
     - DC estimate, bits 15:0 YI and 31:16 YQ.
   * - 0x00408
     - GAIN_EST0
     - RO
     - Applied gain, bits 15:0 XI and 31:16 XQ.
   * - 0x0040C
     - GAIN_EST1
     - RO
     - Applied gain, bits 15:0 YI and 31:16 YQ.
   * - 0x00410
     - TIMING_STEP
     - RO
     - Current NCO step of the timing loop.
   * - 0x00414
     - TIMING_INTEG
     - RO
     - Timing-loop integrator.
   * - 0x00418
     - FOE_EST
     - RO
     - Frequency estimate.
   * - 0x0041C
     - FOE_COARSE
     - RO
     - Coarse frequency estimate of the frequency stage (see Frequency derotation).
   * - 0x00420
     - ADAPT_STATUS
     - RO
     - Bits 2:0 MODE (the adaptation mode in use, coded as BLK_ADAPT.MODE), bit 4 GUARD_ACTIVE,
       bit 5 SINGULAR, bit 6 SNAP_VALID (the coefficient readout holds a snapshot), bits 10:8
       STAGE (0 calibration, 1 blind CMA, 2 blind radius-directed, 3 frequency acquisition,
       4 decision-directed), bits 14:12 ATTEMPT, bit 16 AIDED_X, bit 17 AIDED_Y, bit 18
       ACQ_FAILED, bit 19 ACQUIRED (see Adaptation).
   * - 0x00424
     - ADAPT_UPDATES
     - RO
     - Coefficient updates since record start.
   * - 0x00428
     - ADAPT_DET
     - RO
     - Center-tap determinant monitor.
   * - 0x0042C
     - ADAPT_SNAP_VIDX
     - RO
     - Vector index within the record of the coefficient snapshot.
   * - 0x00430
     - ADAPT_STAGE_VIDX
     - RO
     - Vector index of the last stage change or restart.
   * - 0x00434
     - ADAPT_MEASURE
     - RO
     - Last smoothed error measure of the acquisition controller.
   * - 0x00438
     - TIMING_RATE
     - RO
     - Rate estimate of the timing pull-in (see Resampler and timing).
   * - 0x0043C
     - CAL_STATUS
     - RO
     - Bit 0 DONE, bits 1 and 2 WEAK_X and WEAK_Y, bits 3 and 4 CAND_X and CAND_Y, bits 5 and 6
       FLIP_X and FLIP_Y, bits 9:8 ALIAS (alias index), bits 14:12 STATE (initial-state index) of
       the first-stage calibration (see Adaptation).
   * - 0x00440
     - CAL_SKEW
     - RO
     - Read I-Q skew, bits 15:0 X and 31:16 Y (a symbol is 2**16).
   * - 0x00444
     - CAL_X
     - RO
     - Calibrated factors of X, bits 15:0 CROSS and bits 31:16 GAIN (1.0 is 2**14).
   * - 0x00448
     - CAL_Y
     - RO
     - Calibrated factors of Y, as CAL_X.

Decision and bit-error counters
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Polarization X is at base 0x00500 and Y at 0x00540. Every counter is 48 bits and RO. Reading LO
returns bits 31:0 and latches bits 47:32 of the same counter, which a later read of HI returns
(bits 15:0, upper bits zero). Each counter has its own latch, so reads of other registers in
between do no harm. The latches reset to zero.

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Offset
     - Name
     - Fields
   * - 0x00
     - BER_STATUS
     - Bit 0 LOCK, bits 7:4 HYPOTHESIS.
   * - 0x08, 0x0C
     - BITS_LO, BITS_HI
     - Bits compared.
   * - 0x10, 0x14
     - ERRORS_LO, ERRORS_HI
     - Bit errors.
   * - 0x18, 0x1C
     - SYNC_LO, SYNC_HI
     - Synchronization attempts.
   * - 0x20, 0x24
     - LOSS_LO, LOSS_HI
     - Losses of lock.
   * - 0x28, 0x2C
     - SLIPS_LO, SLIPS_HI
     - Cycle slips.

Statistics
~~~~~~~~~~

Polarization X is at base 0x00600 and Y at 0x00640. The three accumulators are 48 bits and RO,
and follow the LO and HI read rule of the bit-error counters with a latch of their own each. Their
arithmetic is specified with the statistics unit.

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Offset
     - Name
     - Fields
   * - 0x00, 0x04
     - COUNT_LO, COUNT_HI
     - Symbols accumulated.
   * - 0x08, 0x0C
     - SIG_POW_LO, SIG_POW_HI
     - Power of the decided points, in units of 16 LSB squared.
   * - 0x10, 0x14
     - ERR_POW_LO, ERR_POW_HI
     - Power of the error from the decided points, in units of 16 LSB squared.

.. list-table::
   :header-rows: 1
   :widths: 10 20 8 14 48

   * - Address
     - Name
     - Type
     - Reset
     - Fields
   * - 0x00680
     - STATS_STATUS
     - RO
     - 0x00000010
     - Bit 0 COUNTING (the settings in force have HIST_RUN set). Bit 1 ARMED. Bit 2 CAPTURING.
       Bit 3 FULL (the snapshot holds a complete capture). Bit 4 CLEARING (the histogram and
       snapshot RAMs are being cleared), which is set for 4,096 clocks after reset.
   * - 0x00684
     - STATS_SNAP_VIDX
     - RO
     - 0x00000000
     - Vector index within its record of the first vector of the last capture.

Windows
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 22 8 54

   * - Addresses
     - Name
     - Type
     - Layout
   * - 0x01000 to 0x013FF
     - MIMO_COEF
     - RW
     - Word 16 f + t holds tap t (0 to 14) of filter f = 4 out + in. Bits 15:0 are the
       coefficient, reads sign extend it. Words with t = 15 answer SLVERR.
   * - 0x02000 to 0x021FF
     - BFLY_COEF
     - RW
     - Word 32 f + t holds tap t (0 to 30) of filter f (0 xx, 1 xy, 2 yx, 3 yy), real part in
       bits 15:0, imaginary part in bits 31:16. Words with t = 31 answer SLVERR.
   * - 0x03000 to 0x033FF
     - MIMO_COEF_RD
     - RO
     - Coefficient readout of the first stage, layout as MIMO_COEF. Words with t = 15 answer
       SLVERR.
   * - 0x04000 to 0x041FF
     - BFLY_COEF_RD
     - RO
     - Coefficient readout of the butterfly, layout as BFLY_COEF. Words with t = 31 answer
       SLVERR.
   * - 0x08000 to 0x0FFFF
     - SNAP
     - RO
     - Word 2 s + p holds snapshot symbol s of polarization p, I in bits 15:0 and Q in 31:16.
   * - 0x10000 to 0x17FFF
     - HIST
     - RO
     - Word 4096 p + b holds bin b of polarization p, with b = 64 i + q.

Coefficients are 16-bit two's complement with 14 fraction bits. Writes to MIMO_COEF and BFLY_COEF
answer SLVERR and change nothing while the coefficients may be in use, which is while a record
whose descriptor has COEF_INIT 2 is running and while a commit with COEF_LOAD set is busy. A
read of SNAP answers SLVERR while the snapshot captures or the RAMs are cleared, and a read of HIST
while the histogram counts or the RAMs are cleared. Such a read changes neither the counts nor the
capture.

The four readout windows are read through their units. The register file forwards the read and
holds the AXI4-Lite read until the unit answers, which takes 4 clocks for SNAP and HIST. A read
that no unit answers within 16 clocks answers SLVERR. Words with t = 15 in MIMO_COEF_RD and
t = 31 in BFLY_COEF_RD are not forwarded, and the register file answers them SLVERR with the
timing of any other register read. Writes to the readout windows are ignored
and answer OKAY.
