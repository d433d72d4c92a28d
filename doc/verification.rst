Verification plan
=================

The top-level tests run each build of the block in a SystemVerilog testbench made of plain classes
and tasks. Behavioral models stand in for the devices around the block: a host on the AXI4-Lite
port, an AXI4 memory in the memory build, and a capture source and a result sink in the stream
build. The records come from the channel generator, and the reference model checks what the
testbench saw. The same tests run under Verilator and under the simulator, with assertions on.

Testbench
---------

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Part
     - Function
   * - Host
     - AXI4-Lite reads and writes with the write address before the data, the data before the
       address, or both together, reads overlapping writes, byte strobes, and a check of every
       response. A 48-bit counter is read low word first.
   * - Memory
     - Sparse memory of 64-byte beats. Read latency is drawn per burst between two limits (up to
       320 clocks in the tests), and AR, R, AW, W and B each stall at random with a set
       percentage. Up to 16 reads and 16 writes are accepted outstanding. SLVERR or DECERR is
       returned on a chosen read beat and SLVERR on a chosen write burst. The memory checks the
       master's bursts: size 64 bytes, INCR, at most 16 beats, beat aligned, no 4 KB crossing,
       ID 0, ARCACHE 0011, and WLAST on the last beat of each burst in AW order. W beats may
       arrive before their address.
   * - Capture source
     - Sends each record as one packet with random TVALID gaps and TKEEP on a partial last beat.
       A packet can be cut short or extended beyond its descriptor length. A hardware reset ends
       the packet in progress. A soft reset does not, so the block must discard the rest.
   * - Result sink
     - Random TREADY backpressure. It collects every beat and refuses unknown bits in kept bytes.
   * - Bound monitors
     - Bound into ``vn_ingest``, ``vn_resampler``, ``vn_mimo``, ``vn_butterfly``, ``vn_foe``,
       ``vn_bps``, ``vn_decide`` and ``vn_outq``, they write every valid output (lead-in and
       flush slots included) as the packed struct in hex, and refuse unknown bits. A source
       monitor counts the bytes that ingest takes in each record. A coefficient monitor bound
       into each filter logs every update and guard write that the filter accepts, with the
       record and the output vector it takes effect on.
   * - Protocol assertions
     - VALID held with a stable payload until READY on every AXI and AXI4-Stream channel,
       known handshake signals out of reset, and no VALID or READY from the block from the second
       clock of a hardware reset on. The first clock is excluded because a flop that starts at a
       random value sees no reset edge when its reset comes from another flop.
   * - Watchdog
     - Fails a test when no data has moved on the record buses for 50,000 clocks while a record
       is due, or when the test runs past its clock limit. Every wait on a register is bounded.

Every test starts the design from a random initial state of its registers (Verilator
``--x-initial unique`` with a random seed at run time) and asserts the hardware reset for ten
clocks. All random choices of the testbench come from one generator per model, seeded from the
test seed, so a run repeats exactly.

Scoreboard
----------

A test with a case file runs the records of that case as its setup script lists them and writes,
per record, the status file, the result regions (memory build) or the output beats (stream build),
and the monitor traces. The model's comparison then runs over these files, and the test fails if
either the simulation or the comparison fails. The testbench checks the following itself:

- The number of valid symbol times of every record is the number of input samples divided by the
  oversampling ratio, within one. A record cut short counts the samples that entered ingest. With
  the timing loop closed the count follows the sample clock of the channel rather than the ratio
  register, so the model comparison makes this check with the channel's own ratio.
- Every record writes exactly the first 8 T bytes of its symbol region and 2 T bytes of its
  decision region, without a hole, and nothing else is written while it runs. In the stream
  build every record is one packet whose first beat alone has TUSER.SOR, whose TLAST beat has
  TUSER.EOR, and whose TKEEP has the slot pattern.
- REC_STATUS, REC_COUNT and the INT_STATUS bits of every record are as expected, ``irq_o`` is high
  while an enabled status bit is set, and the bytes that entered ingest match the expected input
  length and error flag.

The model comparison checks every unit trace and result region, and the PRBS lock, hypothesis
and 48-bit counters of both polarizations, which the testbench reads after every record that it
waits for alone (a record queued behind another is read only at the end of the queue). A counter
that was due and is missing from the status file fails the comparison.

Queued records can complete faster than the host stages the ones behind them. Each record takes
about 160 clocks of register writes, and a short record of ``queue8`` completes in about 500
clocks, so its eighth push lands after the second record has ended. The testbench therefore
waits until REC_COUNT has passed the records it has finished, and fails when the count runs
ahead by more than the records queued. INT_STATUS.REC_DONE is one sticky bit for every record,
so in a queue it is required after each group of records that completed since the last clear of
INT_STATUS, and a record that completed before that clear is not checked on its own.

A test passes only when the simulation exits with 0, prints its PASS line and logs no error, and
the model comparison passes.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 18 10 50 22

   * - Test
     - Builds
     - What it checks
     - Covers
   * - ``reg_access``
     - both
     - Reset value and access type of every register word, byte strobes, the coefficient windows
       with their SLVERR words, the readout windows (coefficient copies refused before a snapshot,
       SNAP and HIST refused while their RAMs clear after reset and after STATS_CLEAR, HIST
       refused while HIST_RUN is in force, writes ignored), the CTRL action bits reading 0, 33 unmapped addresses, each write order, reads
       overlapping writes, refused pushes with every PUSH_STATUS cause, refused commits with each
       COMMIT_STATUS cause, a direct commit, and ``irq_o`` following enable and clear.
     - Register map
   * - ``hw_reset``
     - both
     - Hardware reset while a record moves data, a read and a write presented in the first clock
       after the reset, the register reset values, then every record of the case against the
       model.
     - Reset of each domain alone
   * - ``soft_reset``
     - both
     - Soft reset while a record moves data: CTRL.SOFT_RESET reads 1, a push and a commit during
       it are refused with REJ_SRST, SRST_DONE, the register file kept, no REC_DONE, an access in
       the first clock after SRST_BUSY falls, then the case against the model. In the stream
       build the reset lands in mid-packet, the open output packet must end with one abort beat
       (TUSER 0x0C), and the rest of the input packet must be discarded.
     - Design review 3, 4 and 11
   * - ``commit_srst``
     - both
     - A commit placed with BLOCK_LOG2 0 and a soft reset written as soon as COMMIT_LAUNCHED is
       seen. COMMIT_ABORT must be set, the active set must be the old one and the pending set the
       aborted one. The record then runs without a new commit and is checked against the model
       with the active set read back. A second commit written while the first is in flight must
       be refused with REJ_BUSY.
     - Design review 4
   * - ``queue8``
     - both
     - Eight records pushed back to back with different ratios, packings, sample widths,
       deskews, DC and gain settings, formats and polynomials, while the host keeps rewriting
       the record-class shadow and staging registers.
     - Design review 6
   * - ``queue_full``
     - both
     - Nine records pushed while the input of the first is held, so that eight wait behind it
       (STATUS shows RUNNING, QUEUE_COUNT 8 and QUEUE_FULL), then one more push. It must set
       QUEUE_OVERFLOW alone in INT_STATUS, with ``irq_o`` following, and leave PUSH_STATUS and the
       queue as they were. The nine records then run against the model and nothing else is
       written.
     - ``vn_tb_cover_seq.push_refused_full``
   * - ``taps_commit``
     - both
     - Tap counts changed in mid-record by a commit, once with a coefficient load, checked at the
       COMMIT_VIDX read back.
     - Tap count changed mid-record
   * - ``commit_first``
     - both
     - Three records whose input is held from the push until a commit has been requested, so that
       COMMIT_BUSY is set with no marker placed and the marker must land on vector 0 with blocks
       of 64, 16 and 1 vectors. The commits change tap counts and test phases, load other host
       coefficients over center taps, and restore the tap counts over kept coefficients, each
       checked against the model from the first vector.
     - ``vn_resampler.rs_cover_commit_sor``, ``vn_mimo.sor_commit_c``,
       ``vn_butterfly.sor_commit_c``
   * - ``commit_inc``
     - both
     - CMA and radius-directed adaptation at an interval of 139 vectors, whose third update takes
       effect on vector 512, and an initializing commit with blocks of 512 vectors requested with
       the input held after the first output. The commit must land on vector 512 and the model's
       increments of both filters on that vector must be non-zero (``expect_acq``), so that the
       host load and the increments meet, and the coefficient log is checked update by update.
     - ``vn_mimo.inc_on_load_c``, ``vn_butterfly.inc_on_load_c``
   * - ``short_records``
     - both
     - Twelve back-to-back records of one to 257 symbols at 1.25, 2 and 8 samples per symbol,
       including single-sample records.
     - Design review 2
   * - ``rerun``
     - both
     - One record run twice, the second time with read latency of 150 to 320 clocks and 30 %
       stalls (memory build) or 40 % gaps and backpressure (stream build). Both outputs must be
       identical to each other and to the model.
     - Design review 5
   * - ``mem_traffic``
     - memory
     - Three records under read latency of 20 to 260 clocks and 10 % stalls on every channel.
     - AXI4 master protocol
   * - ``mem_slow_b``
     - memory
     - The records of ``mem_traffic`` with write responses 900 to 1,200 clocks late and a memory
       that takes up to 32 writes. The write DMA must peak at exactly 16 outstanding bursts.
     - ``vn_wdma.outstanding_full``
   * - ``mem_slverr``
     - memory
     - SLVERR on beat 37 of a record with bursts outstanding at 180 to 240 clocks of latency, and
       on the third beat of an 8 samples per symbol record. RD_ERR, the halted queue with a
       record waiting, and the resume after the host clears RD_ERR.
     - SLVERR mid-burst, design review 10
   * - ``mem_decerr``
     - memory
     - The same with DECERR, the first on a record's first beat.
     - Design review 10
   * - ``mem_bresp``
     - memory
     - SLVERR on a write burst of the symbol region: WR_ERR, the input stopped early, the record
       completed and checked for the input that entered ingest, the halted queue and the resume.
     - BRESP error
   * - ``mem_stop``
     - memory
     - A write error on the third symbol beat of a long record, read at 150 to 300 clocks of
       latency with 20 % R stalls. STATUS.SRC_STOP and INT_STATUS.WR_ERR must be seen while the
       record runs, the input must end early with an error beat, and after the record STATUS must
       show the halted queue with SRC_STOP clear and no read burst outstanding. A write error on
       the last symbol beat of a short record comes after its input has ended, which must then be
       complete. Each record is followed by one that waits in the halted queue until the host
       clears WR_ERR.
     - Source stop
   * - ``stream_gaps``
     - stream
     - Three records with TVALID gaps and TREADY backpressure.
     - Stream flow control
   * - ``stream_tlast``
     - stream
     - An early TLAST and a late TLAST (five beats past the length), each followed by a good
       packet checked against its own descriptor, with LEN_ERR on the two framed records only.
     - Design review 3
   * - ``stream_empty``
     - stream
     - Packets cut by TLAST after 4 bytes of 16-bit samples and 3 bytes of 8-bit samples, which
       hold no whole time instant. Each empty record must give one TLAST beat with TKEEP all clear
       and LEN_ERR, and the full record after it must be the model's.
     - ``vn_sout.empty_last_beat``
   * - ``ratios``
     - memory
     - Records at 1.25, 2, 3.3 and 8 samples per symbol, ratios next to both ends of the range so
       the NCO wraps at both extremes, and short records, every unit output compared.
     - Resampler, anti-alias filter
   * - ``rs_headroom``
     - both
     - Five records with the ADC driven into clipping (8 % to 28 % of the codes at full scale):
       open loop at 1.6, 3.3 and 4 samples per symbol, the timing loop closed at 1.25 samples per
       symbol and +120 ppm, and stage 0 at 1.8 samples per symbol with an I-Q skew. The cubic
       interpolation overshoots the range of the ingest samples, and at 3.3 and 4 samples per
       symbol the anti-alias filter does as well. Every unit trace, the loop registers and the
       stage-0 readouts must be the model's. The case also fails unless the model's resampler
       output holds at least 1,000, 1,000, 500, 700 and 600 samples outside -2048 to 2047 in the
       five records, and its input at least 2,000 and 1,200 at 3.3 and 4 samples per symbol
       (``expect_rs_headroom``).
     - Resampler and anti-alias filter output range
   * - ``packing``
     - memory
     - 8- and 16-bit packing with 6 to 10 significant bits and partial last beats.
     - Unpacking
   * - ``deskew``
     - memory
     - Deskew at -64 and +64 and mixed values per tributary.
     - Deskew
   * - ``deskew_dc``
     - both
     - The DC loop adapting on skewed tributaries: two records with 16-bit packing, where every
       group holds 8 of its 16 lanes, and one with 8-bit packing whose last group holds 6. The
       lanes past a group's count must enter the DC sums as zero, so every unit trace and the
       DC estimates must be the model's. On a delayed tributary the deskew shifter holds a real
       sample in the lane past the count, so a lane left uncleared changes the traces of the
       first two records and the third record's final DC estimate.
     - Deskew, DC loop
   * - ``equalizer``
     - memory
     - Tap counts 1, 3, 15 and 31 with host coefficients, and tap counts and coefficients changed
       by commits inside a record, every MIMO and butterfly output compared with the convolution
       in the model.
     - MIMO and butterfly, tap count changed mid-record
   * - ``phase_search``
     - memory
     - 8, 16, 32 and 64 test phases at windows 9 to 65 under laser phase noise, frequency
       derotation near both edges of its range, and phase-search settings changed by commits.
     - Frequency derotation, phase search
   * - ``prbs_sync``
     - memory
     - PRBS sync for every polynomial and format and each of the 16 hypotheses, with counters
       compared with the model.
     - Decision and BER
   * - ``prbs_zero``
     - both
     - Three records (QPSK and 16-QAM, all four polynomials) whose PRBS starts from an all-zero
       state, so every symbol is one constellation point. The zero stream meets every recursion,
       and the lock must still be refused. Besides the comparison with the model, the case fixes
       the readouts of every record (``expect_status``): neither polarization locked, no bit
       checked or counted in error, and at least one window counted in ``sync_attempts``.
     - PRBS lock on a zero stream
   * - ``cycle_slip``
     - memory
     - Phase steps that force cycle slips, loss of lock and a PRBS resync.
     - Cycle slip at a window edge
   * - ``bps_small_phase``
     - both
     - A constant carrier phase of plus or minus 3 degrees on clean and noisy QPSK and 16-QAM, at
       8 to 64 test phases and windows 9 to 65.
     - Phase-search quantizer
   * - ``loop_ppm``
     - both
     - Timing loop closed against plus and minus 220 ppm at 2 samples per symbol with the largest
       clamp (244 ppm), and plus and minus 55 ppm with a clamp of 16,384 (61 ppm), in records that
       slip more than a symbol with the loop open. The positive-offset records are longer than the
       length that the count needs at their offset. TIMING_STEP, TIMING_INTEG, TIMING_RATE and
       FOE_EST are compared after every record.
     - Timing loop, design review 1
   * - ``loop_wrap``
     - memory
     - Timing loop closed at 1.25 and 8 samples per symbol, where the step can only move away from
       the end of the range, and at 1.26 and 7.99 with offsets in both directions.
     - NCO wrapping at both ratio extremes
   * - ``loop_dgd``
     - memory
     - Half a symbol of DGD between rotated polarizations, 0.4 symbol of skew on one tributary, a
       start 0.3 symbol off and plus and minus 150 ppm, for QPSK and 16-QAM.
     - Timing detector under DGD
   * - ``loop_foe``
     - memory
     - The coarse frequency estimate (``foe_mode`` 2) from a zero start against 2 GHz at 64 GBd and
       plus and minus 0.12 of the symbol rate, for QPSK, 16-QAM and 64-QAM.
     - Frequency estimator
   * - ``loop_commit``
     - memory
     - Gains and clamps of both loops changed by commits inside records, a loop closed and one
       opened by commit, the frequency unit switched between open, coarse and tracking modes, and
       a clamp raised above the one that fixed ``S_min``.
     - Loop settings by commit
   * - ``loop_srst``
     - both
     - The ``soft_reset`` sequence with both loops closed and running when the reset lands, then
       both records of the case against the model.
     - Reset under traffic with the loops running
   * - ``coef_access``
     - memory
     - Byte-strobed writes to MIMO_COEF and BFLY_COEF words, each read back merged with the old
       value of its own word, and reads of the tap 15 and tap 31 words of MIMO_COEF_RD and
       BFLY_COEF_RD, which the register file must refuse with SLVERR in the time of a plain
       register read.
     - Coefficient windows
   * - ``dc_limits``
     - memory
     - DC loops with ``dc_shift`` 0 started from a preset at one end of the range against an
       offset near the other end, so that the state overshoots into both of its saturation
       limits.
     - DC removal
   * - ``stats``
     - both
     - Six records with the statistics settings of each, against the model after every record:
       the six accumulators, STATS_STATUS, STATS_SNAP_VIDX, interrupt bits 16 to 22, every HIST
       bin and every SNAP word. A record of constant samples puts all four slots of every vector
       into one bin on consecutive clocks. The bins of each polarization must add up to the
       symbols of the records that counted. Snapshots start on record start, loss of lock, cycle
       slip and host trigger, and one runs across a record end. HIST is read once while counting
       and must answer SLVERR, then counting stops by a commit. SNAP is read while a capture runs
       and must answer SLVERR.
     - Statistics
   * - ``stats_hw_reset``, ``stats_soft_reset``
     - both
     - Hardware or soft reset while the histogram counts and a snapshot captures. A HIST and a
       SNAP read right after the reset answer SLVERR while STATS_STATUS shows CLEARING, then
       every accumulator and STATS_SNAP_VIDX read 0, sampled HIST and SNAP words read 0, and the
       case runs again as in ``stats``.
     - Statistics clear and reset
   * - ``throughput``
     - memory
     - One million symbols at 2 samples per symbol with 8-bit samples, 200 clocks of read latency
       and 10 % of R and W beats stalled. It prints symbols per clock per polarization, counted
       from the push to REC_COUNT, and fails below 3.8.
     - Throughput target, design review 1 and 8
   * - ``loop_throughput``
     - memory
     - The throughput test with both loops closed, a clock offset of -100 ppm and a carrier offset
       of 0.01 of the symbol rate.
     - Throughput target with the closed loops
   * - ``ratio_long``
     - memory
     - 150,000 symbols at 5.377 samples per symbol and +60 ppm with the timing loop closed, so
       that the vectors retire varying sample counts over a long record, then 3,001 symbols at
       1.3137 samples per symbol and -120 ppm. Each record against the model, with the credit
       assertion at the second record's start and the symbol count within one of samples divided
       by the ratio. It runs in ``make throughput``.
     - Design review 1
   * - ``pull_range``
     - both
     - Timing pull-in with HOLD clear at 2 samples per symbol against +220 ppm (40,000 symbols)
       and -220 ppm (8,000), each also with half a symbol of I-Q skew in one polarization. Every
       record against the model, the symbol count within one of samples divided by the channel's
       true ratio, and TIMING_RATE within 25 ppm of the channel's clock offset, both from the
       channel and not from the model. The pull-in is that of ``pull_range_held``, so records 0
       and 1 read 185.6 and -190.0 ppm and miss the rate check, and the test is listed as a known
       failure.
     - Design review 20, tracking range
   * - ``pull_range_held``
     - both
     - The records and checks of ``pull_range`` with HOLD at its reset value, which changes only
       the target after the handover. Records 0 and 1 read 185.6 and -190.0 ppm in the model and
       miss the rate check, so the test is listed as a known failure (see Held timing and the
       attempt budget).
     - Held pull-in, tracking range
   * - ``pull_low``, ``pull_high``
     - both
     - The same checks at 1.25 and 1.26 samples per symbol and plus and minus 350 ppm, and at 8 and
       7.99 samples per symbol and minus and plus 55 ppm.
     - Tracking range at both ends of the ratio
   * - ``pull_short``
     - memory
     - One held record (HOLD at its reset value) of 8,000 symbols at +220 ppm against the model,
       with the symbol count within one of samples divided by the channel's true ratio and
       TIMING_RATE within 25 ppm of the channel's clock offset.
     - Count invariant on short records
   * - ``pull_count``
     - both
     - Four records of 6,000 to 9,960 symbols at +172 to +220 ppm and 2 samples per symbol, QPSK
       and 16-QAM, with the loop closed (``timing_kp_shift`` 11, ``timing_ki_shift`` 19, the
       largest clamp) and the pull-in at its reset values. Every record against the model, and the
       symbol count within one of samples divided by the channel's true ratio. HOLD is at its
       reset value. With HOLD clear the model gives the same counts, with 12 sub-blocks or 8.
     - Count invariant on short records at positive offsets
   * - ``pull_count_walk``
     - both
     - Ten records with HOLD clear and TARGET at half a symbol, the setting of records that keep
       or load coefficients, at +100 to +220 ppm and 2 samples per symbol, QPSK and 16-QAM, with
       the loop and pull-in of ``pull_count``. Records 0 to 3 hold 16,857, 23,568, 9,293 and
       31,808 samples at +187, +100, +120 and +202 ppm: a raised-cosine pulse of roll-off 1,
       which samples symbols joined by straight lines, then root-raised-cosine pulses of roll-off
       0.3 at 11 dB with a polarization rotation, 0.2 at 16 dB and 0.25 at 19 dB. Records 4 to 9
       were drawn once with a fixed seed and hold 4,000 to 12,000 symbols. Every record against
       the model, and the symbol count within one of samples divided by the channel's true ratio.
       A start on input sample 0 leaves eight of the ten counts more than one over. A run takes
       about 20 seconds in either build.
     - Count invariant with HOLD clear
   * - ``pull_count_ends``
     - both
     - Sixteen records with HOLD clear and TARGET at 0x0000, 0xFFFF, 0x1000 or 0xF000, with the
       loop and pull-in of ``pull_count``, RAMP_SHIFT 13 and 2 samples per symbol, QPSK and
       16-QAM. Records 0 to 5 hold 113,497, 114,692, 116,815, 122,917, 114,096 and 114,254
       samples at -44, -122, +77, +122, -140 and +140 ppm, symbols joined by straight lines.
       Records 6 to 13 take each target at 200 to 220 ppm of either sign, 23,823 to 40,897
       symbols, with raised-cosine, root-raised-cosine and line pulses and noise, and records 14
       and 15 take TARGET 0x0000 at -240 ppm and 0xFFFF at +240 ppm over about 72,900 symbols,
       where the walk against the offset outruns what the clamp leaves the loop. Samples divided by the true ratio lie
       within 0.003 of a whole number (0.012 in record 4, 0.0033 in record 5), on the side where a
       final sampling point outside 0 to 1 symbol breaks the count, and records above a whole
       number are cut to their sample count (channel setting ``samples``). Every record against
       the model, and the symbol count within one of samples divided by the channel's true ratio.
       In the model before the target limits and the wait, 11 of the 16 counts end more than one
       off (records 0 to 5, 7, 9, 13, 14 and 15), and with the limits but without the wait records
       14 and 15 slip a whole symbol. The RTL before the change missed 9 of records 0 to 13 in
       both builds, the same nine as that model. A run takes about 2 minutes in either build.
     - Count invariant with TARGET near either end

   * - ``adapt_cma``
     - both
     - CMA acquisition from center taps on QPSK under a polarization rotation, DGD, skew and IQ
       imbalance with both stages adapting, then decision-directed adaptation from the kept
       coefficients.
     - Adaptation engine, CMA
   * - ``adapt_rde``
     - memory
     - Radius-directed adaptation on 16-QAM and 64-QAM, reached from CMA by the automatic mode
       and set directly, one record with the first stage frozen.
     - Radius-directed mode, automatic mode changes
   * - ``adapt_dd``
     - memory
     - Decision-directed adaptation reached by the staged controller under laser phase noise and
       a frequency offset removed by a preset frequency word in the open mode. On QPSK with 32 test
       phases neither checker runs the record's polynomial, so stage 4 adapts both polarizations
       from the slicer. On 16-QAM with 64 test phases, through the radius-directed stage, X turns
       data-aided at its lock and Y stays on the slicer. Each record must reach stage 4 in the
       model, and ADAPT_STATUS shows the stage after the record.
     - Decision-directed error and its phase
   * - ``adapt_guard``
     - memory
     - Both butterfly outputs start on the X input. Without the guard the determinant monitor
       fires (ADAPT_STATUS.SINGULAR, ADAPT_DET, interrupt bit 23) and one polarization is lost,
       with the guard both polarizations come out and lock, and a re-armed guard is run once.
     - A CMA run that locks both outputs to one polarization
   * - ``adapt_commit``
     - memory
     - Tap counts changed twice by commits while both stages adapt, and a record whose mode is
       switched from frozen to CMA and then to decision-directed by commits.
     - Tap count changed mid-record while adapting, mode forced by commit
   * - ``adapt_mimo``
     - memory
     - The first stage adapting under per-tributary skew and IQ imbalance, then frozen in a
       second record.
     - First-stage adaptation
   * - ``adapt_hw_reset``, ``adapt_srst``
     - memory, both
     - The ``hw_reset`` and ``soft_reset`` tests on adapting records, so that the reset lands
       with updates in flight.
     - Reset of the adaptation engine in mid-update
   * - ``acq_stages``
     - both
     - Every stage change of the automatic mode by its update limit (QPSK from CMA to the
       frequency stage, 16-QAM through the radius-directed stage) and by its threshold, with
       limits longer than the record, on both formats.
     - Acquisition controller, design review 19
   * - ``acq_restart``
     - both
     - A checker programmed with the wrong X polynomial, so that all three attempts time out and
       the record ends with ACQ_FAILED and interrupt bit 24, and an offset of 0.1249 of the
       symbol rate read from a start word of -0.01 as its alias, which the alias restart of the
       second attempt corrects.
     - Lock timeout, restart, design review 19 and 21
   * - ``acq_monitor``
     - both
     - Both butterfly outputs start on the X input with no guard window. The determinant monitor
       restarts the attempt once. The next update reads a capture from before the restart's loads
       and is not judged, and the record locks from the second initial state.
     - A CMA run that locks both outputs to one polarization
   * - ``acq_aided``
     - both
     - Data-aided adaptation entered at lock and left at loss of lock on QPSK and 16-QAM, through
       a quarter-turn carrier step and a step of one eighth of a turn at the edge of the phase
       search window, each followed by a PRBS resync.
     - Cycle slip at a window edge, data-aided reference
   * - ``acq_commit``
     - both
     - The acquisition tap count changed and decision-directed mode forced by commits in stage 1,
       a forced CMA record handed to the automatic mode, and a commit that loads coefficients in
       the frequency or decision-directed stage and so restarts the sequence.
     - Mode forced by the host, tap count changed mid-stage
   * - ``acq_commit_guard``
     - both
     - Lock timeouts with a guard count of 2. In the first record the guard load of each restart
       comes at its vector w, so the update before w is not guarded and the guard write falls on
       the second update after w. In the other two an initializing commit at vector 512, in a
       forced mode and in the automatic mode, overtakes the restart decided at vector 439, which
       must then load neither its stage nor its guard count. The model's dropped decisions and
       the vectors of its guard writes are part of ``expect_acq``.
     - Guard load of a restart voided by a commit
   * - ``acq_freq``
     - both
     - Offsets of plus and minus 0.124 and 0.1249 of the symbol rate on QPSK, 16-QAM and 64-QAM in
       records of 3,000 symbols, with FOE_COARSE and FOE_EST compared after every record.
     - Frequency range edges, design review 17 and 21
   * - ``acq_hw_reset``, ``acq_srst``
     - both
     - The ``hw_reset`` and ``soft_reset`` tests on staged records, with the reset placed in the
       frequency stage. ADAPT_STATUS must then read stage 1, attempt 0 and no flag, and
       ADAPT_STAGE_VIDX 0.
     - Reset of the controller in mid-stage
   * - ``acq_rerun``
     - both
     - The ``rerun`` test on a staged record through lock, data-aided adaptation, a loss of lock
       and the resync.
     - Design review 18
   * - ``acq_blind_short``
     - both
     - The short blind loop at an interval of 8 and a delay of 32 with 31 butterfly taps and the
       first stage frozen, to lock in stage 4, and a lock timeout that restarts into the short loop
       and ends with ACQ_FAILED. Four commits that the specification refuses (a delay other than 96
       or 32, an interval below 8, the short delay with the first stage adapting) must each set
       COMMIT_REJECT with the interval cause and leave the active set unchanged. A third record
       commits the short delay in stage 1 after blind stages at 96, so the first short update
       ends an interval whose earlier vectors ran with the delay of 96.
     - Design review 28
   * - ``cal_skew``
     - both
     - Stage 0 on nine short records with I-Q skews of 0, plus and minus 0.45, 0.55 and 0.75 symbol
       in one polarization and 0.7 with 0.3 in the two. The read skew must lie within the
       specification's read accuracy of the channel's, modulo one symbol, and the candidates,
       alias list and loaded skew must be the model's (``expect_stage0``). A tenth record has a
       weak tone (roll-off 0.02, ``cal_tone_min`` 255), and its weak flags must be the model's.
     - Design review 25
   * - ``cal_pair``
     - both
     - Skews of 0.7 and 0.3 symbol read as -0.28 and +0.31 with ``cal_alias_zero`` 0. The first
       attempt opens the eye without a lock, the second flips the wrong polarization and closes it,
       and the third must load the pairing (+0.7, +0.3) and lock.
     - Design review 25
   * - ``cal_restart``
     - both
     - A restart after a wrong-alias attempt, with the coefficient log checked update by update,
       the imbalance blocks rerun after the alias restart and the calibrated readout after it. Two
       more records repeat it with a CMA step change after one blind update, and without
       imbalance blocks and with one CMA update per stage 1, where the update decided between the
       alias restart and its vector w must not count as one of stage 1.
     - Design review 26
   * - ``cal_imbalance``
     - both
     - Stage 0 at 0 and 0.8 symbol of skew with 8 degrees of phase and 1 dB of gain imbalance in
       both polarizations. CAL_SKEW, CAL_X and CAL_Y must lie within the specification's accuracy
       of the channel's skew, phase error and gain ratio.
     - Design review 27
   * - ``cal_readout``
     - both
     - Two records drawn as the acquisition draws are, 16-QAM and 64-QAM, with skews read
       directly and through their aliases. The readout must lie within the specification's
       accuracy of the channel generator's settings, and the symbol count of record 1 (+181 ppm,
       14,400 symbols) within one of samples divided by the channel's true ratio.
     - Design review 27, host readout
   * - ``cal_commit``
     - both
     - Initializing commits during the timing pull-in (vector 256, which cuts the record-start
       calibration short), after it (1024) and in the decision-directed stage (2048). Each enters
       stage 0 at its vector, runs its own tone and imbalance blocks with loads at the vectors the
       specification gives, and the record locks. The pull-in runs 8 sub-blocks of 64 vectors,
       so it hands over at vector 575. HOLD is clear, because records that load host
       coefficients have no stored tone reference for a held timing (README, Known issues), so
       each record starts half a symbol in and walks its target to TARGET after the handover. The
       channel is half a symbol late, so that this start, where TARGET (half a symbol) keeps the
       timing, lies on the symbol instants that the host's center taps expect. Without the delay
       no record locks in the model.
     - Design review 29
   * - ``cal_freeze``
     - both
     - Stage 0 with the first stage frozen by the host, whose loads still come at their vectors
       while no first-stage increment is applied, and with HOLD, where only the decision-directed
       stage adapts the first stage. Both records lock.
     - First stage frozen and held
   * - ``cal_srst``
     - both
     - A soft reset between the skew load and the end of stage 0, with a register access in the
       first clock after it. CAL_STATUS and CAL_SKEW must read 0, CAL_X and CAL_Y 0x40000000 and
       the stage 1, and the rerun of the case must match the model. Its second record, 8,000
       16-QAM symbols, must reach the decision-directed stage.
     - Soft reset in mid-calibration
   * - ``commit_guard_mirror``
     - both
     - A forced CMA record with a guard count of 1 and random host coefficients. The commit that
       loads them is written 100 clocks after the push with blocks of 64 vectors and lands on
       vector 128, after the guarded update of vector 87 and before its guard write at vector 183,
       which must mirror the X filters as loaded at vector 128. ``expect_acq`` fixes both vectors.
     - Guard write after an initializing commit of a forced mode
   * - ``commit_strobe_restart``
     - memory
     - Every judged update of the automatic mode restarts. In six records an initializing commit
       with blocks of one vector is written one clock later than in the record before and lands
       on vectors 854 to 859, so that the MIMO input of one of them meets the update strobe of
       vector 791. Every commit must void the restart at vector 887 (``expect_acq``).
     - Initializing commit in the clock of an update strobe
   * - ``commit_strobe_update``
     - memory
     - The same sweep over vectors 138 to 157 in 20 short records, which passes the clocks in which
       the commit reaches the butterfly input and then the MIMO input with the update strobe of
       the guarded update of vector 87. Every commit must drop that update's increments and guard
       write at vector 183 in both filters.
     - Initializing commit in the clock of an update strobe
   * - ``foe_short_blocks``
     - both
     - Frequency tracking with blocks of 16 vectors in records of 13, 100 and 13 data vectors, so
       that the flush vectors of each record leave the phase search after the next record has
       queued its first block end.
     - Frequency blocks of 16 vectors
   * - ``srst_aided``
     - both
     - Twelve soft resets, 400 to 1,280 clocks after the push of a clean QPSK record with vectors
       back to back, at least one of them with both checkers locked, then the record against the
       model.
     - Soft reset with the data-aided reference in use
   * - ``commit_block_write``
     - both
     - Sixteen commits with blocks of 8 vectors in one forced CMA record with vectors back to
       back, each written one clock later after its predecessor and followed at once by a write
       of BLOCK_LOG2 6, so that the next block boundary comes closer to the write until one write
       lands in the clock in which its marker is placed. The markers must lie on blocks of 8
       vectors and the record must match the model.
     - BLOCK_LOG2 written while a marker is placed

Every ``adapt_`` test compares the coefficient monitors' logs with the updates of the model and
replays them: the MIMO and butterfly outputs of every data vector must equal the filters of the
model run with the logged updates, applied at the logged vectors. Apart from the two reset tests,
they run their records one at a time. The host writes CTRL.COEF_SNAP 600 clocks after a record
starts running, waits for SNAP_VALID and reads every word of both readout windows while the
record runs, which must equal the model's registers at the reported ADAPT_SNAP_VIDX. After the
record it reads interrupt bit 23, ADAPT_STATUS bits 5:0, ADAPT_UPDATES and ADAPT_DET, which must
equal the model's.

The ``acq_`` tests run their records one at a time as well, without the snapshot. While a record
runs the host samples ADAPT_STAGE_VIDX, ADAPT_STATUS and ADAPT_STAGE_VIDX again in a loop, and
keeps each changed pair whose two index reads agree. Every kept pair must be a stage change or
restart of the model's history, in order, and the AIDED bits must follow the model's data-aided
flags in order. After the record, interrupt bits 23 and 24, ADAPT_STATUS bits 19:8 and 5:0,
ADAPT_UPDATES, ADAPT_DET, ADAPT_STAGE_VIDX, ADAPT_MEASURE, FOE_COARSE and the loop registers must
equal the model's. Each record also states in ``expect_acq`` what the model must reach, such as
its sequence of stages and attempts, so that a case that misses its point fails. The coefficient
log replay applies the model's restart loads and stage changes, which the monitors do not log,
and leaves out the increments that a restart load replaces. The ``cal_`` tests also read CAL_STATUS, CAL_SKEW,
CAL_X and CAL_Y after every record, which must equal the model's, and list the vectors of the
first-stage loads that the model must make (``cal_loads``, ``cal_at_commits``).

Unit testbenches
----------------

Units whose ports are not reachable in full from the top level have their own testbenches, which
run in ``make test-units``. The stream input, ingest and anti-alias filter testbenches run under
the simulator, and the others under Verilator.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Target
     - What it checks
   * - ``test-sin``
     - 300 records through ``vn_sin`` with random TVALID gaps, TKEEP on non-TLAST beats and
       backpressure from ingest. Packets match their descriptor length, end early, end late
       inside the TLAST beat or run on for whole beats, and a length may end on a beat boundary
       or inside a beat. Every beat to ingest is compared with the framing rules, and so is the
       LEN_ERR count of each record. ``stop_i`` in mid-packet must give one error beat and drop
       the rest of the packet, and ``stop_i`` after the input has ended must have no effect. An
       abort in mid-packet, followed by ``clear_i``, must drop the held beats, keep TREADY low
       and make the next record skip the rest of the aborted packet.
   * - ``test-resampler``
     - Two testbenches. The first drives ``vn_resampler`` with groups of 0 to 16 samples at random
       gaps, from random initial state. Every output vector, its sideband and the clock it leaves,
       every output credit, the sample credits, each commit marker, ``s_min_o`` and TIMING_STEP
       after every issue are compared with the model's resampler. The records cover ratios at both
       ends of the range and beyond it, 12-bit full-scale pairs whose interpolation leaves the
       12-bit range, pairs of plus or minus 3,457 (one beyond the anti-alias filter's largest
       output) that drive the output into its 13-bit saturation and random 13-bit inputs at both
       ends of their range. The generator fails when the 12-bit pairs stay within 12 bits or the
       peak pairs miss the saturation. Other records are empty or short, use 64 test phases or
       commit markers, or are cut by a clear or a hardware reset, and 24 are random. Five more
       close the timing loop (``timing_kp_shift`` 10, ``timing_ki_shift`` 16) against a sample
       clock offset by plus and minus 200 ppm with the largest clamp and by 50 ppm with a clamp of
       16,384 at 2 samples per symbol, and by plus and minus 100 ppm at 3.3 samples per symbol. The
       loop records hold the target at their reset values, except three that walk it (HOLD clear).
       One of these, at +200 ppm with ``timing_ramp_shift`` 10 and ``timing_target`` 0x3000, lands
       on the end of its walk, which lies below zero against the start half a symbol in. Two more
       take sub-blocks of 128 vectors, one of which holds v_p, and 8 sub-blocks, where the rate is
       the provisional one alone. Four records of 0 to 3 samples, closed at vector 0 and two of
       them with HOLD clear, cover records without a valid output sample. The model must track each
       offset to within half of it over the last 200 vectors. TIMING_INTEG must stay within the
       clamp and equal the model's after every record. The per-tributary tones of every data vector
       on ``tones_o``, with their marks and the clock they leave, are compared with the model's
       tones.

       The second (``tb_ted.sv``, ``gen_ted.py``) drives ``vn_ted`` and ``vn_ted_pull`` alone with
       13-bit samples over the whole range of the type. Every tone with its clock, marks and use
       flag, every loop event's mode, the provisional correction from vector v_p - 32 on, the phase
       of every vector from the handover on, the target of every tracked vector and the rate are
       compared with the model. The 43 records cover random, edge and paired samples, cross tones
       exactly at 16 * 8191**2, a record of 24,000 vectors whose smoother passes 2**44, two records
       of 65,700 vectors with sub-blocks of 2**15 vectors, ``timing_pull_sub_log2`` 0 with lag 1
       and vectors on every clock (design review 37), a record at the reset values with a residual
       rate and 12 random pull-in records. In one of the long records the tones turn, so that the
       reference depends on the stride of 2**16 times the rate between the two sub-block centres. A
       second record at the reset values and a third with sub-blocks of one vector run with the
       loop open at vector 0. Four records at 120 to 200 ppm turn the tones by a fifth of a turn or
       more over the pull-in, and together they turn sub-blocks back from all four quadrants of
       the table. Eight records with HOLD clear take TARGET 0x0000, 0x3FFF, 0x4000, 0xC000, 0xC001
       and 0xFFFF with the loop closed at vector 0, and 0x0000 and 0xFFFF with it open, and their
       walks land a quarter of a turn inside either end. Two records at -235 and +235 ppm with
       HOLD clear, TARGET 0x0000 and 0xFFFF and RAMP_SHIFT 13 have a phase that outruns the walk
       by an eighth of a turn, so the walk waits and goes on when the phase comes round again. The
       detector's phase does not follow the target in this testbench, so the tones of every record
       whose walk must land drift towards its end. A held record without the pull-in, whose
       handover lies beyond three eighths of a turn and whose TARGET is 0xFFFF, walks back to that
       limit. The random records draw the loop open at vector 0 in one of four, HOLD,
       ``timing_target`` and ``timing_ramp_shift`` 0 to 7, and every other one runs 100 to 300
       vectors past the pull-in. The generator fails when the tone or smoother bound is not
       reached, when the turning record gives no rate, when the reset-value record forms no
       residual rate, when the open one forms no rate or a provisional rate, when a record at 120
       to 200 ppm turns less than a fifth of a turn or those records leave a quadrant unreached,
       when the walk of the cross-tone record, of either reset-value record, of the held record or
       of a target record does not land at its end, or when a 235 ppm record withholds no step or
       takes none after one. A wait at a lag of exactly -2**13 turn is reached by no record, so
       the boundary of the wait is checked only by the ``target_wait`` assertion where it occurs.
       ``make -C dv/unit/resampler test-ted-follow`` runs 24 records that end 2 to 25 vectors
       after their pull-in, each followed without a clear by a record with 2 sub-blocks that
       starts while the first one's turn and reference passes still run. Those passes go on under
       the second record's settings and meet its lag passes (``pull_pass_one``) at ends of 3, 7,
       8, 11 and 16 to 24 vectors, and at ends of 16 to 25 vectors the turn passes read past the
       last of the 12 entries of the sub-block store (``pull_turn_index``). It is a known failure
       kept out of ``make test`` (README, Known issues).
   * - ``test-aaf``
     - ``vn_aaf`` alone, one stimulus line per clock. The expected groups come from
       ``vn_aaf.py`` of the model, and their clocks from the filter's latency in the
       specification. The clock, marks, error flag, count and all 64 lanes of every output group
       are compared, and a missing or extra group fails. The ``sets`` run loads a ratio inside
       the range of every coefficient set, a ratio below one and the largest ratio, and drives
       random, clipped-tone, edge and worst-case-sign samples in groups of 16 and 8 samples, with
       random gaps, error ends and garbage in idle clocks and in the lanes above the count. ``short`` runs records of 0 to 16, 20 and 23 samples,
       and ``clear`` cuts records with a clear, alone or in the clock of a group (the last group
       included), and then runs set 0 without a load. The generator fails when no expected output
       leaves the 12-bit range. The expected outputs reach both ends of the filter's output range
       (-3,456 and 3,455).
   * - ``test-bps``
     - ``vn_bps`` fed at random gaps with vectors from a phase-search reference written from the
       carrier recovery section of the interface specification, which evaluates its tables from
       their formulas apart from the RTL table generator. Four stimulus files cover QPSK,
       16-QAM and 64-QAM at 8 to 64 test phases and windows of 9 to 65 symbols, commits into and
       out of 64 test phases at half rate, odd half windows after a clear, small constant phases
       and distances at their limit, strong phase noise with unwraps and slips, and clears and
       hardware resets in mid-record, in mid-look-ahead and right after a record start. Every
       output vector and its sideband is compared.
   * - ``test-adapt``
     - ``vn_adapt`` between the real ``vn_mimo``, ``vn_butterfly``, ``vn_foe`` and ``vn_bps``,
       driven with the model's resampler output at random gaps, from random initial state. Every
       update and guard write must reach its filter at the vector the model gives, with the
       model's values, and ``stat_o`` and the guard pulses are compared after every record. Five
       runs cover CMA, radius-directed, decision-directed and automatic modes with intervals of
       88 to 255 vectors, tap counts from 5 to 31 and a frozen first stage (``modes``), commits
       of tap counts and mode in mid-record (``commit``), a singular start with the guard off,
       re-armed and on (``guard``), window reads before a snapshot, while one is pending and
       while the record runs, including the SLVERR words (``snapshot``), and a clear and a
       hardware reset with updates in flight, each followed by a window read in the first clock
       after it (``resets``). A sixth run (``stages``) takes the acquisition controller through
       stage changes by threshold and by limit, lock timeouts on checkers that never lock, a
       monitor restart, ACQ_FAILED, a CMA step point and an initializing commit that voids a
       decision, with the controller's status fields compared after every record. The
       ``calibration`` run adds ``vn_ted`` to form the tones and checks every first-stage load of
       stage 0 (its vector and all 240 registers) with alias restarts, an entry at an
       initializing commit and HOLD. The ``blind_short`` run takes the short blind loop at an
       interval of 8, a delay of 32 and 31 taps through three records, one with an initializing
       commit, with every increment, guard write and status word compared. ``first_commit`` places
       an initializing commit of the automatic mode on the first data vector of two records.
       ``clear_entry`` issues a clear while the start vector of a stage-0 record is between the
       MIMO input and the phase-search output, and then runs a record with alias restarts.
       ``forced_commit`` ends stage 0 and then makes an initializing commit of forced CMA in the
       same interval, whose update must leave out the stage-0 vectors. ``commit_points`` makes
       automatic initializing commits on consecutive vectors and two vectors apart, enters the
       shortest stage-0 run at a record start and at both commits with vectors back to back, and
       commits a forced mode on the vector where stage 0 ends and on the vector where a stage
       change takes effect (design review 34). Every controller decision must reach each filter
       at vector w + 1 (MIMO) or w + 2 (butterfly) with the model's stage, attempt and restart.
       ``guard_commit`` makes a forced initializing commit before a guarded update is formed, whose
       guard write must mirror the X filters loaded by the commit. ``commit_strobe`` places
       automatic initializing commits on the clock of an update strobe at the MIMO input and at
       the butterfly input, on the clock in which a short-loop slot opens, and between a short
       update and its decision. Both runs failed on the engine before the guard mirror was voided
       under the rule of the increments and before a commit in the clock of a strobe counted as
       passed.
   * - ``test-adapt-grad``
     - ``vn_adapt`` alone, from random initial state. The testbench stands in for ``vn_mimo``,
       ``vn_butterfly``, ``vn_foe`` and ``vn_bps`` with their latencies and look-ahead and for the
       butterfly registers, whose center taps change at every vector, and fills every stage with
       random values and directed extremes. Every MIMO and butterfly increment must come with input
       vector m + 97 or m + 98 and equal the value that ``gen_grad_tests.py`` computes from the
       errors of the model, bit for bit. Five runs cover CMA, radius-directed and decision-directed
       modes on all three formats and automatic modes on QPSK and 16-QAM, with intervals of 88 to
       255 vectors (``random``, 24 records), shifts of 0, 1, 2 and 31 with increments and mappings
       saturated both ways and rounding ties of both signs (``extremes``), sparse samples that put
       many sums on a tie (``ties``), commits in mid-record, frozen stages, short last vectors and
       updates at a record's end (``edges``), and butterfly inputs on the corners of the 14-bit
       square (``corner``). The generator fails when a run misses a case that it was written for.
       The runs ``random_moved``, ``extremes_moved`` and ``edges_moved`` repeat the same draws with
       the imaginary part of every input sample of -8192 - 8192j raised to -8191, which keeps the
       rest of the arithmetic checked apart from that corner (design review 24). The ``wide`` run
       drives the MIMO input past 12 bits, in three records within plus or minus 2,561 and two at
       the full 13-bit range, with mappings and increments saturated both ways, and its generator
       fails when the input misses 2,561, the 13-bit ends or a saturation.

       The target first runs two smaller testbenches. ``test-csel-add`` compares
       ``vn_csel_add`` with the plain sum at WIDTH and LOW_W of 36 and 18, 38 and 13, 48 and 1, and
       67 and 66, over corner operands, carries across the split and 20,000 random sums each.
       ``test-grad-scale`` drives ``vn_adapt_grad_scale`` alone with 3,000 sets of 31 sums at every
       shift, with ties of both signs, values at the saturation bound and the ends of the 38-bit
       input, and compares every lane with ``sat(rnd(G, sh), 32)``. Each set must give one
       ``valid_o``, with the latency of the first set.
   * - ``test-add-tree``
     - ``vn_add_tree`` at 1, 2, 3, 5, 8, 17, 31, 60 and 62 terms in two lanes, one term set per
       clock for 3,000 clocks, with terms at both ends of their range and at random. Every sum is
       compared with the plain sum computed in the testbench, and the tag with its latency. Each
       term count must give exactly its number of sums.
   * - ``test-foe``
     - ``vn_foe`` driven with symbols, controller events and a stand-in of the phase search that
       returns each vector's phases at the pipeline's latency. Like the phase search, the stand-in
       shifts lead-in slots through its look-ahead line and clears the line at a record start, so
       a record's last vectors leave after the next record has begun to enter. Five runs (coarse,
       staged, track, records, events) cover modes 0 to 3, stage events, alias and monitor
       restarts, an initializing commit that drops an event inside its 96 vectors, back-to-back
       blocks of 16 vectors and the block-length clamp. They also cover records back to back
       whose flush vectors leave after the next record's first block end is queued, a block end
       that the phase search never emits, and controller events of a record that arrive after
       the next record has begun to enter. A sixth run (clears) cuts eight records with
       ``clear_i`` in each clock from the one in which the coarse estimate of block end 63 enters
       the arctangent to the one in which it leaves, and the unit's assertions must hold through
       every clear. Every vector's frequency word and FOE_COARSE are compared with a reference of
       the frequency section written apart from the model (``dv/unit/foe/foe_ref.py``).
   * - ``test-ingest``
     - ``vn_ingest`` through 40 hardware resets and clears with a random record set on
       ``rec_cfg_i`` and ``s_min_valid_i`` high. Without a record start the estimates stay at
       zero, no beat is accepted and no group leaves. After a start the estimates show the
       presets (tributary 0's gain preset on all four in shared mode) and beats are accepted.

Cover points
------------

The plan's cover points are the rows of the table below. A point named after a module is a cover
property, either of the RTL (``VN_COVER``) or of a checker module that the testbench binds into
the RTL (``vn_tb_cover_seq``, ``vn_tb_cover_ctl`` and ``vn_tb_cover_cal`` in
``dv/tb/vn_tb_cover.sv``). The Verilator models count cover properties beside lines and branches,
summed over the instances and parameter sets of a module. A point named ``mem.*`` or
``stream.*`` is a bus event that the testbench counts, and every test writes these counts to
``cover.txt`` in its folder.

``make coverage`` adds up the hits of every passing CI test (``dv/tb/cover_points.py``) and
appends to ``build/cov/report.txt`` each point with its hits and the tests that hit it, followed
by the other cover properties, which are reported but not gated. The job fails when a point of
the table has no hit and is not listed in ``dv/cover_exclusions.txt`` with its reason, when a
point is absent from the data of every test, and when a passing test left no ``coverage.dat`` or
``cover.txt`` or a line that cannot be read. Known failures are not counted.
``make coverage-report COV_TESTS="..."`` builds the report from the named tests as they last ran.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Point
     - Event
   * - ``mem.read_full``
     - A read burst is accepted that brings the outstanding bursts to 16.
   * - ``mem.read_error_behind``
     - A read error beat is returned while other read bursts are outstanding.
   * - ``mem.w_before_aw``
     - A W beat arrives before the address of its burst.
   * - ``mem.write_error``
     - A write burst is answered with an error response.
   * - ``mem.w_stall``
     - A W beat is held by a stalled WREADY.
   * - ``stream.input_gap``
     - The testbench source leaves a gap of idle clocks in the input stream.
   * - ``stream.output_stall``
     - An output beat is held by a stalled TREADY.
   * - ``vn_rdma.outstanding_full``
     - The read DMA has 16 bursts outstanding.
   * - ``vn_rdma.error_with_bursts_behind``
     - The read DMA takes an error beat with other bursts outstanding.
   * - ``vn_rdma.stop_while_reading``
     - A source stop arrives while reads are outstanding.
   * - ``vn_wdma.abort_with_writes``
     - A soft reset aborts the write DMA with writes outstanding.
   * - ``vn_wdma.outstanding_full``
     - The write DMA has 16 bursts outstanding.
   * - ``vn_sout.empty_last_beat``
     - The stream output sends the TLAST beat of an empty record, with TKEEP all clear.
   * - ``vn_tb_cover_seq.push_refused_srst``
     - A push is refused during a soft reset (REJ_SRST).
   * - ``vn_tb_cover_seq.push_refused_length``
     - A push is refused for its length (REJ_LENGTH).
   * - ``vn_tb_cover_seq.push_refused_align``
     - A push is refused for an unaligned address (REJ_ALIGN).
   * - ``vn_tb_cover_seq.push_refused_coef_init``
     - A push is refused for COEF_INIT 3 (REJ_COEF_INIT).
   * - ``vn_tb_cover_seq.push_refused_ratio``
     - A push is refused for its ratio (REJ_RATIO).
   * - ``vn_tb_cover_seq.push_refused_adc_bits``
     - A push is refused for ADC_BITS (REJ_ADC_BITS).
   * - ``vn_tb_cover_seq.push_refused_deskew``
     - A push is refused for a deskew byte (REJ_DESKEW).
   * - ``vn_tb_cover_seq.push_refused_modulation``
     - A push is refused for MODULATION 3 (REJ_MODULATION).
   * - ``vn_tb_cover_seq.push_refused_full``
     - A push to the full queue is dropped (QUEUE_OVERFLOW).
   * - ``vn_tb_cover_seq.commit_refused_srst``
     - A commit is refused during a soft reset (REJ_SRST).
   * - ``vn_tb_cover_seq.commit_refused_busy``
     - A commit is refused while the last one is busy (REJ_BUSY).
   * - ``vn_tb_cover_seq.commit_refused_mimo_taps``
     - A commit is refused for MIMO_TAPS (REJ_MIMO_TAPS).
   * - ``vn_tb_cover_seq.commit_refused_bfly_taps``
     - A commit is refused for BFLY_TAPS (REJ_BFLY_TAPS).
   * - ``vn_tb_cover_seq.commit_refused_bps_window``
     - A commit is refused for WINDOW (REJ_BPS_WINDOW).
   * - ``vn_tb_cover_seq.commit_refused_adapt_mode``
     - A commit is refused for MODE (REJ_ADAPT_MODE).
   * - ``vn_tb_cover_seq.commit_refused_adapt_interval``
     - A commit is refused for an interval or blind delay (REJ_ADAPT_INTERVAL).
   * - ``vn_tb_cover_seq.commit_refused_acq``
     - A commit is refused for an acquisition or stage-0 field (REJ_ACQ).
   * - ``vn_tb_cover_seq.commit_refused_timing_pull``
     - A commit is refused for LAG or BLOCKS (REJ_TIMING_PULL).
   * - ``vn_seq.commit_direct_seen``
     - A commit is applied between records.
   * - ``vn_seq.commit_finish_seen``
     - A commit is applied inside a record at its marker.
   * - ``vn_seq.commit_abort_seen``
     - A soft reset aborts a busy commit (COMMIT_ABORT).
   * - ``vn_tb_cover_seq.record_one_sample``
     - A record of one input sample starts.
   * - ``vn_resampler.rs_cover_sor_eor``
     - A record leaves the resampler in one vector.
   * - ``vn_resampler.rs_cover_err``
     - A vector with the error flag leaves the resampler.
   * - ``vn_resampler.rs_cover_commit_sor``
     - A commit marker is placed on a record's first vector.
   * - ``vn_mimo.sor_commit_c``
     - The first stage loads a vector that carries both the record start and a commit.
   * - ``vn_butterfly.sor_commit_c``
     - The butterfly loads a vector that carries both the record start and a commit.
   * - ``vn_mimo.inc_on_load_c``
     - The first stage takes increments on the vector of an initializing commit.
   * - ``vn_butterfly.inc_on_load_c``
     - The butterfly takes increments on the vector of an initializing commit.
   * - ``vn_tb_cover_ctl.cma_end_threshold``
     - The CMA stage ends on its threshold.
   * - ``vn_tb_cover_ctl.cma_end_limit``
     - The CMA stage ends on its update limit.
   * - ``vn_tb_cover_ctl.rde_end_threshold``
     - The radius-directed stage ends on its threshold.
   * - ``vn_tb_cover_ctl.rde_end_limit``
     - The radius-directed stage ends on its update limit.
   * - ``vn_tb_cover_ctl.foe_end_threshold``
     - The frequency stage ends on its threshold.
   * - ``vn_tb_cover_ctl.foe_end_limit``
     - The frequency stage ends on its block count.
   * - ``vn_tb_cover_ctl.restart_timeout``
     - An attempt restarts after a lock timeout.
   * - ``vn_tb_cover_ctl.restart_monitor``
     - An attempt restarts on a firing of the determinant monitor.
   * - ``vn_adapt_ctl.ctl_alias_c``
     - A timeout moves the alias schedule on (alias restart).
   * - ``vn_adapt_ctl.ctl_failed_c``
     - The last attempt fails and ACQ_FAILED is set.
   * - ``vn_tb_cover_ctl.stage0_end``
     - Stage 0 ends and the controller enters stage 1.
   * - ``vn_adapt_cal.cal_skew_load_c``
     - Stage 0 loads the skew of the first stage.
   * - ``vn_adapt_cal.cal_iq_load_c``
     - Stage 0 loads an imbalance correction.
   * - ``vn_adapt_cal.cal_alias_c``
     - Stage 0 takes an alias restart.
   * - ``vn_tb_cover_cal.tone_weak``
     - Stage 0 reads a tone with a weak polarization.
   * - ``vn_adapt_short.short_land_c``
     - An update of the short blind loop lands its increments.
   * - ``vn_adapt_short.short_write_c``
     - The short blind loop makes a guard write.
   * - ``vn_adapt_sched.sched_guard_write_c``
     - A guarded update writes the mirrored butterfly filters.
   * - ``vn_adapt_seq.seq_fire_c``
     - The determinant monitor fires.
   * - ``vn_adapt_err.err_aided_c``
     - Both polarizations are data-aided in the decision-directed stage.
   * - ``vn_prbs_check.lock_c``
     - A PRBS checker locks.
   * - ``vn_prbs_check.loss_c``
     - A PRBS checker loses its lock.
   * - ``vn_prbs_check.few_ones_c``
     - A lock is refused because the window holds too few ones.
   * - ``vn_foe.foe_cover_coarse``
     - The frequency unit applies a coarse estimate.
   * - ``vn_foe.foe_cover_track``
     - The frequency unit applies a nonzero tracking step.
   * - ``vn_foe.foe_cover_alias``
     - An alias restart changes the frequency word.
   * - ``vn_ted_pull.pull_cover_load``
     - The timing pull-in hands its estimate over.
   * - ``vn_ted_pull.pull_cover_track``
     - The timing pull-in applies a tracking step.
   * - ``vn_ted_target.target_cover_wait``
     - The walk of the timing target withholds a step while the loop lags it.
   * - ``vn_adapt_snap.snap_done_c``
     - A coefficient snapshot completes.

``vn_win_port.read_timed_out`` is left out of the table, because every unit answers its window
reads within the time that the register map gives, so no stimulus at the ports reaches it.

Every test also prints its bus counts at its end (peak outstanding bursts, error responses,
stalled beats and input gaps), and the records checked.

Accuracy
--------

The accuracy target compares the output SNR of the block with that of a double-precision twin of
the same algorithms, and the block may fall short of the twin by at most 0.3 dB on either
polarization. ``make accuracy`` runs the channels of the two records of
``dv/tests/cases/accuracy.json`` through the memory build under Verilator in the normal case flow,
with the block settings of the acquisition draws of their format (``accuracy_case`` of
``vn_targets.py``, stage 0 included). The records run one at a time with the loop, controller and
stage-0 registers read after each (the sequence of ``acq_stages``), so the outputs of every unit
must first be bit-exact with the reference model. The twin is the staged acquisition of
``dv/model/vn_twin_acq.py``, given the record's block-class settings (``twin_settings`` in
``vn_targets.py``) and the record's own front end through the twin's timing pull-in. Both records
run 100,000 symbols, and the SNR is measured over the symbols from 1,024 after the block's lock to
64 before the end, which must be at least 16,384.

Both records start from center taps with the timing loop closed and the staged acquisition at
the settings of the twin's study, the 64-QAM record with those of 64-QAM, which are also the
settings of the acquisition draws of each format. The channel of each is listed below. The
frequency offset, linewidth and symbol rate are those of the specification's point (2 GHz and
100 kHz at 64 GBd), expressed per symbol.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Setting
     - Record 0
     - Record 1
   * - Modulation, channel SNR (Es/N0)
     - 16-QAM, 18 dB
     - 64-QAM, 24 dB
   * - Symbols, samples per symbol, pulse
     - 100,000, 2, RRC 0.1
     - 100,000, 2, RRC 0.1
   * - Skew (symbols, XI XQ YI YQ)
     - 0.4, 0, 0, 0
     - 0.4, 0, 0, 0
   * - Gain and phase imbalance (both polarizations)
     - 1 dB, 8 degrees
     - 1 dB, 8 degrees
   * - Frequency offset, linewidth (fraction of the symbol rate)
     - 0.03125, 1.5625e-6
     - 0.03125, 1.5625e-6
   * - Polarization (``pol_theta``, ``pol_phi``, ``pol_theta_out``), DGD
     - 0.7, 0.4, 0.3 rad, 0.2 symbol
     - 0.7, 0.4, 0.3 rad, 0.2 symbol
   * - Sample clock, ADC
     - +20 ppm, 8 bits
     - +20 ppm, 8 bits

.. list-table:: Block settings of the accuracy and acquisition records
   :header-rows: 1
   :widths: 40 60

   * - Group
     - Settings
   * - Timing loop
     - closed with the pull-in, ``timing_kp_shift`` 10, ``timing_ki_shift`` 18, ``timing_clamp``
       65,535
   * - Frequency unit
     - staged mode, blocks of 256 data vectors, 12 blocks in the frequency stage (8 for 64-QAM),
       ``foe_track_shift`` 1
   * - Phase search
     - 32 test phases, window 33
   * - Filters
     - 15 MIMO taps (5 while blind, 7 for 64-QAM, cross-polarization filters held), 31 butterfly
       taps (7 while blind, 11 for 64-QAM)
   * - Adaptation
     - automatic mode (staged), interval 88, CMA for 160 updates at shift 2 (64-QAM 200 updates,
       shift 3 from update 100 and 4 from 150), no radius-directed stage, guard 60 updates, lock
       timeout 200 updates, 5 attempts, decision-directed and data-aided shift 7 (64-QAM 8), MIMO
       shift 2 while blind and 7 after (64-QAM 8)
   * - Stage 0 and blind loop
     - stage 0 enabled at the twin's defaults and the blind stages at interval 88 and delay 96
       (see Acquisition for the fields)

The earlier tree ran these records with 9 and 7 butterfly taps, a count-driven mode sequence and
a frequency loop closed by a commit at vector 4,096, and the settings of that tree followed from
a study of the twin. With PRBS data every bit obeys the recursion of its
polynomial (for PRBS23, b[n] = b[n-18] xor b[n-23]), so each 16-QAM symbol is fixed by the symbols
5 and 6 places earlier, and each 64-QAM symbol by those 3 and 4 places earlier. Lags inside the
span of the butterfly leave the CMA cost nearly flat in some directions: over 15 taps its
smallest Hessian eigenvalue is 0.019 with the PRBS23 symbols and 2.55 with the same symbols
shuffled. With 31 taps CMA on 16-QAM stalls near 11.5 dB where the least-squares limit is 28.9 dB,
and the frequency loop, closed from the start, runs away to 0.055 to 0.070 of the symbol rate
while CMA wanders. A butterfly shorter than those lags, a first stage fast enough to remove the
skew, and a frequency loop closed only after CMA has settled avoid the three effects. The
radius-directed stage did not help in the twin and is left out. The butterfly CMA arithmetic of
the twin is checked against a separate NumPy form of the adaptation section in
``test_twin_chain.py``.

The twin (``dv/model/vn_twin_acq.py`` on the front end of ``vn_twin_timing.py``, both built on
``vn_twin.py``) runs every stage on real numbers without rounding, saturation or table lookups. Its
ingest loops and anti-alias filter are unrounded, the timing loop places Catmull-Rom interpolation
at real positions with the exact angle of the detector, the filters hold real coefficients, the
adaptation engine forms its errors and increments exactly, the frequency estimator sums the fourth
powers of its pairs at one fixed scale, takes the exact angle of the sum and derotates by the exact
phase, and the phase search compares unquantized distances. Quantization by the ADC belongs to the
channel, so both see the same samples.

The output SNR is measured against the transmitted symbols after the PRBS lock. The lock point is
the first symbol from which both polarizations stay locked to the record's end, read from the
output queue trace of the simulation. The measurement runs from 1,024 symbols after that point to
64 symbols before the record's end, and the twin is measured over the same symbols. Each output
polarization is matched to the transmitted polarization and delay (within 64 symbols) whose
cross-correlation with it has the largest magnitude. One complex gain g, fitted by least squares,
then scales the transmitted symbols s, and the SNR is the energy of g s divided by the mean
squared error between the output and g s. A quarter-turn ambiguity of the phase search is taken up
by g, but a cycle slip inside the measured symbols lowers the figure. A record that does not lock,
or leaves too few symbols to measure, fails the target.

.. list-table::
   :header-rows: 1
   :widths: 28 16 40 16

   * - Figure
     - Target
     - Measured
     - Make target
   * - Outputs of every unit, both records
     - bit-exact
     - bit-exact on both records in both runs (every unit trace, both result regions, loop
       registers, stage-0 readouts and PRBS counters)
     - ``make accuracy``
   * - Output SNR of 16-QAM at 18 dB, block against twin, the records' settings (stage 0 on)
     - at most 0.3 dB below
     - not measured: the block locks from symbol 97,884, which leaves too few symbols
     - ``make accuracy``
   * - Output SNR of 16-QAM at 18 dB, block against twin, stage 0 off
     - at most 0.3 dB below
     - 0.02 dB below at most (target met): block 15.02 / 15.24 dB, twin 15.01 / 15.25 dB (X / Y),
       block locked from symbol 80,476, measured over symbols 81,500 to 99,932
     - ``make accuracy ACC_SETTINGS='{"cal_enable": 0}'``
   * - Output SNR of 64-QAM at 24 dB, block against twin
     - at most 0.3 dB below
     - not measured, no PRBS lock held to the record's end in the block or the twin, with stage 0
       on (second half -34.55 / -28.29 dB in the block, -13.56 / -17.65 dB in the twin) or off
       (-23.54 / -30.43 dB and -14.57 / -10.36 dB)
     - both runs

These figures come from the present tree, with the 13-bit outputs of the anti-alias filter and the
resampler. ``ACC_SETTINGS`` replaces block settings of both records, here ``cal_enable``, which is
off at reset. With stage 0 on, stage 0 loads zero skew for the ambiguous read of X (an I-Q skew of
0.4 symbol) and moves the lock about 17,000 symbols later, as on the acquisition draws, which
leaves this record too little time. With stage 0 off the 16-QAM record locks at symbol 80,476 and
holds the lock to the record's end, and the block stays within 0.02 dB of the twin over the 18,432
symbols measured. The 64-QAM record locks in neither the block nor the twin, so neither has
converged. The acquisition draws of 64-QAM fail the same way (see Acquisition).

On the tree before stage 0 was built, the 16-QAM record locked at symbol 60,228 and stayed within
0.11 dB of the twin (block 14.27 / 14.55 dB, twin 14.39 / 14.64 dB) over 38,680 symbols. On the
tree before the widths changed, with stage 0 on, it locked from symbol 98,396.

On the earlier tree, with the count-driven sequence, 9 and 7 butterfly taps and 64,000-symbol
records, the 16-QAM record fell short of the twin by 0.32 dB on X over the 4,516 symbols after its
lock at symbol 58,396, and the same record run to 100,000 symbols lost the lock again. Before
those settings both records ran with 31 butterfly taps, both loops closed from the start, 30 CMA
updates, 60 radius-directed updates and a MIMO shift of 9, and neither locked in the block or in
the twin.

Acquisition
-----------

``make acquisition`` draws seeded random cases, each one record of 100,000 symbols from center
taps with the block settings of the accuracy records (``block_settings`` of ``vn_targets.py``, the
staged acquisition with the settings of the twin's study per format), and runs every case through
the memory build
under Verilator with the model comparison of every unit. A case passes when the simulation and the
comparison pass and both polarizations are locked from a symbol before 100,000 to the record's
end. The misses are printed as a list with their reason. The draws of case n depend on n alone.

The block settings enable stage 0 in every record, whatever its reset value, and set stage 0 and
the blind loop to the twin's defaults (``DEFAULTS`` of ``vn_twin_cal.py`` and ``vn_twin_acq.py``)
in the units of the registers. ``twin_settings`` maps the fields back, so the twin run of a
planned record uses the same settings to the registers' resolution.

.. list-table:: Stage-0 and blind-loop fields of the acquisition and accuracy records
   :header-rows: 1
   :widths: 40 30 30

   * - Field
     - Value
     - Twin setting
   * - ``cal_enable``, ``cal_hold``, ``cal_alias_zero``
     - 1, 0, 1
     - ``cal``, ``cal_hold``, ``alias_zero``
   * - ``cal_tone_log2``, ``cal_tone_blocks``
     - 10, 2
     - ``cal_block_log2``, ``cal_blocks``
   * - ``cal_iq_log2``, ``cal_iq_blocks``, ``cal_iq_shift``
     - 7, 8, 1
     - the same names
   * - ``cal_tone_min``
     - 8 (0.00195)
     - ``cal_tone_min`` 0.002
   * - ``cal_alias_skew``
     - 51 (0.199 symbol)
     - ``alias_skew`` 0.2
   * - ``cal_alias_eye``
     - 1,639 for 16-QAM, 390 for 64-QAM
     - ``alias_eye`` 0.5 squared level unit
   * - ``acq_blind_interval``, ``acq_blind_delay``
     - 88, 96
     - ``blind_interval``, ``blind_delay``

The accuracy records and the acquisition cases run the top-level test ``acq_stages``
(``TARGETS_TEST`` of ``dv/accuracy.mk``), which reads the controller and stage-0 registers after
each record, so the model comparison also covers ADAPT_STATUS, ADAPT_MEASURE, CAL_STATUS,
CAL_SKEW, CAL_X, CAL_Y and the sampled stage history. Each case then prints the host's readout against the channel's settings and writes it to
``readout.json`` in its folder.

.. list-table:: Readout of an acquisition case
   :header-rows: 1
   :widths: 30 70

   * - Figure
     - From
   * - Read skew per polarization
     - CAL_SKEW, against the channel's I skew less its Q skew, modulo one symbol
   * - Loaded skew
     - CAL_SKEW with the FLIP and CAND bits of CAL_STATUS and ``cal_alias_zero``
   * - Cross and gain factors
     - CAL_X and CAL_Y, against the tangent of the channel's phase error and its gain ratio over
       the cosine of that error
   * - Frequency error
     - FOE_EST against the channel's offset, modulo one turn per symbol
   * - Eye
     - ADAPT_MEASURE as ``SUM * 2**15 / COUNT`` over the squared level unit, when STAGE is 3 or 4
       (in the blind stages it is the dispersion and is printed as such)

The summary gives the largest and the rms error of the read skew and of both factors over all
polarizations. They are figures here, not a pass or fail, because the specification's limits for the
factors hold only with the candidate nearest the channel's skew loaded, which the defaults do not
load for an ambiguous read. The top-level tests ``cal_skew``, ``cal_imbalance`` and
``cal_readout`` check the limits. A miss is classed by the rule of the twin (``cause`` of ``vn_twin_acq.py``),
first by a loaded skew more than a quarter symbol from the channel's, then by a frequency word
more than 1e-3 of the symbol rate off, then by the eye at the record's end (open below 0.5). A case
whose registers were not read back counts as failed.

.. list-table:: Draws of an acquisition case
   :header-rows: 1
   :widths: 40 60

   * - Setting
     - Range
   * - Modulation and channel SNR
     - 16-QAM at 18 dB for even n, 64-QAM at 24 dB for odd n
   * - Polarization rotations at both ends of the DGD
     - uniform on the Poincare sphere
   * - DGD
     - 0 to 0.5 symbol
   * - Skew per tributary
     - -0.4 to +0.4 symbol
   * - Gain and phase imbalance per polarization
     - -1 to +1 dB, -8 to +8 degrees
   * - Frequency offset
     - -0.125 to +0.125 of the symbol rate
   * - Carrier phase, timing offset
     - any, -0.5 to +0.5 symbol
   * - Sample clock
     - -200 to +200 ppm
   * - Linewidth, ADC
     - 100 kHz at 64 GBd, 8 bits

``ACQ_CASES`` sets the number of cases (4 by default, 200 for the full set) and ``ACQ_FIRST`` the
first case number, so a long set can be split into runs. ``ACQ_JOBS`` sets how many cases run at
once (1 by default). Each case runs in its own folder, ``targets/acquisition/case_N`` in the build
folder, and the case lines, the summary and the list of misses are printed in case order. The full
set passes when at least 196 of 200 cases lock, and a smaller set when no more than 2 % of its
cases miss.

The reference model runs once per case, in the comparison, and takes about 20 seconds over the
100,000 symbols. The case is generated without the expected counts, which the flow does not
read, and a case whose simulation fails skips the comparison. In decision-directed mode the model
keeps the state of its frequency unit and phase search between updates and extends it with the
new vectors only, so its time grows linearly with the record length. One case takes 35 to 80
seconds, and the full 200 cases took about 65 minutes with ``ACQ_JOBS=3`` on a machine shared
with other runs.

With the timing loop closed the testbench leaves the symbol count to the model comparison, which
checks it against the channel's own clock (samples in divided by the sampled ratio, within one).
On the earlier tree, with the count-driven sequence and the determinant timing loop, that check
failed in many cases. The count missed the channel's ratio by 1 to 31 symbols (median 2.6)
while the timing loop was still acquiring, although every unit trace, both result regions and the
PRBS counters were bit-exact with the model, so the model made the same count. The
specification does not say what the count invariant allows while the loop acquires.

Every figure of the block or the model in this section and its studies was measured before the
outputs of the anti-alias filter and the resampler widened from 12 to 13 bits, except the first
row below. Only that run and the records of ``TwinTest`` (Closed loops against the twin) have been
repeated since. Elsewhere the present tree in these sections is the tree of those runs.

.. list-table::
   :header-rows: 1
   :widths: 28 16 40 16

   * - Figure
     - Target
     - Measured
     - Make target
   * - Cases locked within 100,000 symbols, draws 0 to 39, with the held timing (HOLD and 12
       sub-blocks at their reset values) and its walk back from beyond three eighths of a turn,
       the phase-search limit of 127, the nearer candidate and the fixes of design review rows 43
       to 50
     - at least 196 of 200
     - 19 of 40 (16-QAM 13 of 20, 64-QAM 6 of 20). Every case was bit-exact with the model, the
       symbol count within one of the channel's ratio included. The walk back acts in draws 8, 10,
       12, 13, 15, 22, 29, 30, 37 and 38, whose handover phase lies beyond three eighths of a turn
       in the model, and of these 12, 13, 22, 37 and 38 locked. The other 30 draws run exactly as
       before the walk back, when 18 of the 40 locked (12 and 6) and case 37 (+125 ppm) failed
       the model comparison on its symbol count alone (100,001 against 99,999.99). Misses by the
       twin's rule: a loaded skew more than a quarter symbol off in 14 (16-QAM 7, 64-QAM 7), the
       frequency word off in 3 (64-QAM) and a closed eye in 4 (64-QAM). With the walk's wait of
       design review row 52 the run was repeated and gave the same 19 locks, the same misses by
       cause and every case bit-exact with the model (the draws use TARGET 0x8000, so its limits
       do not act). The 200-case set was not run on this tree
     - ``make acquisition ACQ_CASES=40 ACQ_JOBS=4``
   * - Cases locked within 100,000 symbols on the present tree, with the 13-bit samples, staged
       acquisition with stage 0 at the settings of the table above
     - at least 196 of 200
     - 88 of 200 (16-QAM 85 of 100, 64-QAM 3 of 100), target missed. Every case was bit-exact
       with the model, the symbol count within one of the channel's ratio included. The 16-QAM
       misses are cases 8, 10, 22, 36, 48, 64, 72, 74, 78, 156, 178, 184, 188, 196 and 198, and
       the 64-QAM locks cases 7, 129 and 171. The 112 misses by the twin's rule: a loaded skew
       more than a quarter symbol off in 85 (16-QAM 14, 64-QAM 71), the frequency word off in 12
       (16-QAM 1, 64-QAM 11) and a closed eye in 15 (64-QAM). The read skew lay within 0.226
       symbol of the channel's (rms 0.036), beyond the specification's 0.18 only for X of case
       186 as on the 12-bit tree
     - ``make acquisition ACQ_CASES=100 ACQ_JOBS=2``, with ``ACQ_FIRST=0`` and ``ACQ_FIRST=100``
   * - Cases locked within 100,000 symbols, staged acquisition with stage 0 at the settings of
       the table above, 12-bit tree
     - at least 196 of 200
     - 92 of 200 (16-QAM 89 of 100, 64-QAM 3 of 100), target missed. Locks from symbol 72,212
       (median 86,068). Every case was bit-exact with the model, the symbol count within one of
       the channel's ratio included. The 108 misses by the twin's rule: a loaded skew more than a
       quarter symbol from the channel's in 81 (16-QAM 10, 64-QAM 71, in 80 of them the wrong
       skew is an ambiguous read loaded as zero), the frequency word off in 11 (64-QAM), a
       closed eye in 15 (64-QAM) and an open eye in 1 (16-QAM). The 16-QAM misses are cases 8,
       10, 48, 64, 68, 74, 78, 118, 156, 178 and 190, and every 64-QAM case but 71, 129 and 171
       missed. The read skew lay within 0.221 symbol of the channel's (rms 0.036) over the 400
       polarizations, and only case 186 (X, DGD 0.44 symbol, -85 ppm) lay beyond the
       specification's 0.18
     - ``make acquisition ACQ_CASES=200`` as three runs, cases 0 to 35 (``ACQ_JOBS=4``), 36 to
       99 (``ACQ_FIRST=36``, 2 jobs) and 100 to 199 (``ACQ_FIRST=100``, 5 jobs), on the tree
       before the last two changes to the adaptation engine (timing and shared constants), which
       the unit and top-level tests show bit-exact. Cases 100 to 105 ran in two of the runs with
       the same outcome
   * - Cases locked within 100,000 symbols, staged acquisition without stage 0, which the
       harness did not yet program
     - at least 196 of 200
     - 85 of 200 (16-QAM 82 of 100, 64-QAM 3 of 100), target missed. Locks from symbol 58,900
       (median 75,500, 24 after symbol 92,000). Every case was bit-exact with the model, the
       symbol count within one of the channel's ratio included. The 115 misses did not lock:
       16-QAM cases 4, 8, 10, 22, 38, 48, 70, 74, 110, 124, 126, 132, 136, 138, 156, 170, 188
       and 190, and every 64-QAM case but 13, 75 and 105
     - ``make acquisition ACQ_CASES=200 ACQ_JOBS=5``
   * - Cases locked within 100,000 symbols, count-driven sequence of the earlier tree with the
       settings of the accuracy records of that tree
     - at least 196 of 200
     - 30 of 200, all of them 16-QAM (30 of the 100 16-QAM cases, none of the 100 64-QAM
       cases). 82 cases failed the comparison on the symbol count alone (5 of these locked), 88
       did not lock
     - ``make acquisition ACQ_CASES=200``
   * - Cases locked within 100,000 symbols, the earlier settings (31 butterfly taps, both
       loops closed from the start, 30 CMA and 60 radius-directed updates, MIMO shift 9)
     - at least 196 of 200
     - 4 of 200 (cases 42, 96, 126 and 148, locked from symbols 99,540, 98,636, 99,532 and
       93,812). 82 cases failed the comparison on the symbol count alone, 114 did not lock
     - ``make acquisition ACQ_CASES=200`` with those settings in ``BLOCK``

The staged run took 39 minutes with ``ACQ_JOBS=5``. The twin, with its front ends computed
afresh and on a tree whose twin differs from this one only in settings that are off by default,
locks 109 of the same 200 draws (16-QAM 88, 64-QAM 21, ``make acquisition-twin ACQ_CASES=200
ACQ_JOBS=2``). Of the block's misses, 9 of the 16-QAM and 18 of the 64-QAM draws lock in the
twin, and the block locks three 16-QAM draws (36, 76 and 160) that the twin does not. So the
fixed-point chain loses draws against the twin, mostly 64-QAM ones. The causes found are given
under Fixed-point noise budget and Acquisition against the twin. The model's closed loops fall
short of the twin as well (see Closed loops against the twin). A first run on the tree before a
restart's guard load moved to the restart's own vector, stopped after 84 draws, gave the same
outcome on each of them.

With stage 0 programmed, ``make acquisition ACQ_CASES=2 ACQ_JOBS=2`` was first run on cases 0
and 1. Both simulations passed. The model comparison of that tree rejected the first sampled
status of each record, which is the reset state (stage 1 at vector 0) read before the record's
first vector reached the engine, because its list of stale samples did not yet hold that state.
With the reset state accepted, both records were bit-exact with the model. Case 0 locked from
symbol 81,060 and case 1 missed with a closed eye (0.60). The readout of the two cases is below.

.. list-table:: Stage-0 readout of acquisition cases 0 and 1 (X / Y)
   :header-rows: 1
   :widths: 28 36 36

   * - Figure
     - Case 0 (16-QAM)
     - Case 1 (64-QAM)
   * - Channel's I-Q skew
     - +0.266 / -0.612 symbol
     - -0.297 / +0.430 symbol
   * - Read skew (CAL_SKEW)
     - +0.268 / +0.411 symbol
     - -0.296 / +0.437 symbol
   * - Loaded skew
     - 0 / 0 (both ambiguous)
     - 0 / 0 (both ambiguous)
   * - Cross factor against the channel's
     - +0.110 / -0.046 against -0.011 / +0.115
     - +0.122 / +0.011 against +0.092 / +0.053
   * - Gain factor against the channel's
     - 1.102 / 0.989 against 1.122 / 1.020
     - 0.987 / 0.913 against 1.021 / 0.945
   * - Frequency error at the record's end
     - -1.3e-5 turn per symbol
     - +4.8e-5 turn per symbol
   * - Eye at the record's end
     - 0.35
     - 0.60

The read skews lie within 0.023 symbol of the channel's. The factors were formed with zero skew
loaded for both polarizations, so they carry the error of the missing deskew. The twin with the
stage-0 defaults locks case 0 from symbol 75,332 and case 1 from 99,480. The 200-case run with stage 0 is in the results
table above.

The count-driven runs miss the target by far, and most locks come late in the record (18 of the
30 after symbol 92,000). The twin, run on the first eight draws with the current settings, locks one of
them (case 4, which the block also locks), so the algorithms at these settings and not the
fixed-point arithmetic limit acquisition.

Acquisition study in the twin
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The staged acquisition of the plan (blind, frequency acquisition, decision-directed, data-aided,
with supervision) is modelled first in ``dv/model/vn_twin_acq.py``, a double-precision twin that
keeps the block's vector timing. The adaptation engine takes one symbol per polarization per
vector, in the slot that rotates with the vector index, sums gradients over an interval of K
vectors and applies them D vectors after the interval's last vector. The blind stages can take
their own interval and a delay below D (D_CMA), which runs them in the short loop of the engine,
with the controller's decisions still taking effect D vectors after the update. Each vector carries
the stage and attempt that were current when it passed, and an update applies only the vectors of
the current stage and attempt, so the first update after a change is empty. The PRBS lock, the
locked hypothesis and the phase of the phase search are read with their own vector. A frequency
word takes effect 48 vectors after the block end that produced it. The checker is the checker of
the model fed a vector at a time (``test_twin_acq.py`` compares the two on a stream with a loss of
lock). The resampler output comes from the timing pull-in of ``vn_twin_timing.py``, computed once
per case and cached in the build folder. The runs with the walk in this section and its parts
took a walk from input sample 0 with the rate of the whole pull-in, which the twin no longer
runs, and were not repeated with the present walk.

``make acquisition-twin ACQ_CASES=200 ACQ_JOBS=2`` runs the draws of ``make acquisition``
(``random_case`` of ``vn_targets.py``, unchanged) through the twin and prints, per case, the
symbol of the lock or the stage, attempt and frequency error of the miss, then the count per
format and the settings used. With ``ACQ_STAGES=1``, the default, each case line is followed by
the vectors at which stage 0 and each stage of each attempt end (see Held timing and the attempt
budget). ``ACQ_TWIN_SETTINGS`` takes a JSON object of settings that replace the defaults. A case
counts as locked under the rule of ``make acquisition`` (both polarizations locked from a symbol
before 100,000 to the record's end). One case takes 5 to 20
seconds once its resampler output is cached, and about 13 seconds more the first time.

The fourth-power sum of the frequency estimator weights each pair by its own magnitude to the
fourth power (a fixed scale). The twin took this first, and the specification and the model
followed, because the per-pair power-of-two scaling of ``norm16`` made a pair's weight depend on
its angle and biased the estimate. On 20,000 synthetic 16-QAM symbols at 18 dB with an offset of
-0.062 of the symbol rate, the scaled sum read -0.0743 and the fixed-scale sum -0.0622. On case 0, whose offset is
-0.062, the scaled sum read between 0.117 and 0.125 in magnitude in every block of 8,000
symbols of the blind stage, close to the edge of the range, so no attempt could lock.

Settings
^^^^^^^^

.. list-table:: Default settings of the twin (``DEFAULTS`` in ``vn_twin_acq.py``)
   :header-rows: 1
   :widths: 40 60

   * - Setting
     - Value
   * - Butterfly taps, blind stages and after
     - 7, then 31 (outer taps zero and frozen while blind)
   * - Interval and delay
     - K = 88, D = 96 for every stage
   * - Blind stage
     - CMA for 160 updates at step shift 2, no radius-directed updates, guard for the first 60
       updates of an attempt
   * - MIMO filter while blind
     - step shift 2, only the 5 center taps of the four filters within each polarization adapt,
       the cross-polarization filters hold their initial values
   * - Frequency acquisition
     - 12 blocks of 256 vectors, blind CMA continues
   * - Decision-directed and data-aided
     - step shift 7, MIMO step shift 7 on every tap of all 16 filters, fine tracking with gain
       shift 1 per 256-vector block
   * - Supervision
     - restart after 200 updates without lock or on a singular determinant (threshold 0,
       so off), initial states identity, 45-degree rotation, circular and their mirror images,
       5 attempts, alias margin 0.01 of the symbol rate
   * - Eye measure
     - hand-over threshold 0 and tracking threshold 0, so neither is used
   * - 64-QAM in place of the above
     - 11 butterfly taps and 7 MIMO taps while blind, CMA for 200 updates at step shift 2,
       then 3 from update 100 and 4 from update 150, 8 frequency blocks, decision-directed and
       MIMO decision-directed step shift 8

The eye measure is the mean decision error power after the phase search, in units of the
squared level unit (half the spacing of adjacent levels), with the slicer of the
decision-directed error applied to every update's symbols and smoothed over 8 updates. A
closed eye gives about 0.67, because the error is then spread evenly over the decision cell, and
a locked 16-QAM output at 18 dB gives about 0.35. It can end the frequency acquisition stage
early (``eye_threshold`` after ``foe_min_blocks`` blocks) and hold fine tracking until the eye
has opened (``track_eye``).

The stage thresholds are left at zero, so every stage ends on its update limit. Neither the CMA
nor the radius dispersion told an open eye from a closed one on these records. On case 18 the
radius dispersion fell to 0.085 of the CMA radius while both outputs carried the same
polarization at -1.7 and 6.8 dB, because the rings of 16-QAM lie so close that any signal has a
small distance to the nearest one.

Settings under the key ``qpsk``, ``qam16`` or ``qam64`` apply to records of that format only and
replace the common value. The host programs the registers per record and knows the record's
modulation, so per-format values need no decision in the block. The step schedules and the other
settings of the table below exist only in the twin. A JSON object in
``ACQ_TWIN_SETTINGS`` replaces a format's whole entry, not single settings within it, so
``{"qam64": {}}`` returns 64-QAM to the common values.

.. list-table:: Settings of the decision-directed start and the step schedules
   :header-rows: 1
   :widths: 30 70

   * - Setting
     - Effect
   * - ``cma_steps``, ``mimo_steps``
     - list of [updates, shift], each shift taking over once the blind updates of the attempt
       reach that count (the frequency acquisition stage counts as blind)
   * - ``dd_steps``
     - the same for the decision-directed step shift, counted from the stage's start
   * - ``dd_narrow_updates``
     - butterfly taps outside the acquisition width stay at zero for this many
       decision-directed updates
   * - ``dd_gate``
     - decision errors whose power exceeds this many squared level units are left out of the
       gradient (0 is off). Data-aided errors are always kept
   * - ``stop_go``
     - each real and imaginary part of a decision error is kept only where it has the sign of
       the Sato error (stop-and-go). Data-aided errors are always kept
   * - ``all_slots``
     - every symbol of every vector enters the gradient, against one slot per vector in the
       block. A diagnostic of the update rate only, which the engine cannot do

Settings tried
^^^^^^^^^^^^^^

Every row ran cases 0 to 19 (ten of each format) with the defaults of the time except as listed.
Up to the row marked as the defaults, the defaults of the time adapted all 16 MIMO filters on
all 15 taps at shift 3 while blind. The twin has no random element, so
``make acquisition-twin ACQ_CASES=20 ACQ_JOBS=2`` with a row's settings in ``ACQ_TWIN_SETTINGS``
reproduces that row. Every row of this table ran without settings of its own for 64-QAM, so
``"qam64": {}`` must be added to a row's settings now.

.. list-table::
   :header-rows: 1
   :widths: 64 12 12 12

   * - Settings
     - 16-QAM
     - 64-QAM
     - Total
   * - Closed timing loop of ``vn_twin.py``, CMA 60 updates at shift 2, radius-directed 40,
       8 frequency blocks, restart after 80 updates, no guard
     - 2 of 10
     - 0 of 10
     - 2 of 20
   * - The same with the timing pull-in
     - 0 of 10
     - 0 of 10
     - 0 of 20
   * - K = 8, blind delay 32, CMA 150 at shift 1, MIMO shift 3, radius-directed 100 at shift 1,
       decision-directed shift 4, no guard
     - 0 of 10
     - 0 of 10
     - 0 of 20
   * - K = 22, D = 96, CMA 400 at shift 1, MIMO shift 5, guard 200, decision-directed shift 5,
       MIMO shift 8, restart after 300 updates
     - 0 of 10
     - 0 of 10
     - 0 of 20
   * - CMA 120, no radius-directed stage, guard 60, 16 frequency blocks, restart after 200 updates
     - 5 of 10
     - 0 of 10
     - 5 of 20
   * - The same with decision-directed shift 8, or 6, or a 15-tap butterfly, or 9 acquisition taps
     - 5 of 10 each
     - 0 of 10 each
     - 5 of 20 each
   * - CMA 60, guard 30, 8 frequency blocks, restart after 60 updates
     - 3 of 10
     - 0 of 10
     - 3 of 20
   * - CMA 80, guard 40, 16 frequency blocks, restart after 200 updates
     - 5 of 10
     - 0 of 10
     - 5 of 20
   * - CMA 160, guard 60, 12 frequency blocks, restart after 200 updates (former defaults)
     - 7 of 10
     - 1 of 10
     - 8 of 20
   * - CMA 200, guard 60, 10 frequency blocks
     - 6 of 10
     - 0 of 10
     - 6 of 20
   * - CMA 180, guard 100, 12 frequency blocks
     - 8 of 10
     - 0 of 10
     - 8 of 20
   * - Defaults with CMA shift 3
     - 7 of 10
     - 0 of 10
     - 7 of 20
   * - Defaults with a blind delay of 32 vectors
     - 7 of 10
     - 0 of 10
     - 7 of 20
   * - K = 22 with D = 96 at the defaults' step per vector (CMA shift 0, MIMO shift 1, 640 CMA
       updates, guard 240, decision-directed and MIMO shift 5, restart after 800 updates)
     - 0 of 10
     - 0 of 10
     - 0 of 20 (every case diverged)
   * - The same with a blind delay of 32
     - 0 of 10
     - 0 of 10
     - 0 of 20
   * - The same with a blind delay of 32 and MIMO shift 3
     - 1 of 10
     - 0 of 10
     - 1 of 20
   * - CMA 60, 8 frequency blocks, decision-directed shift 5, restart after 80 updates
     - 2 of 10
     - 0 of 10
     - 2 of 20
   * - The same with MIMO decision-directed shift 5
     - 1 of 10
     - 0 of 10
     - 1 of 20
   * - CMA 40, guard 40, decision-directed once the eye measure is below 0.5 after at least 4
       frequency blocks (at most 200), tracking only below 0.5, restart after 60 updates
     - 4 of 10
     - 0 of 10
     - 4 of 20
   * - The same with both eye thresholds at 0.45
     - 3 of 10
     - 0 of 10
     - 3 of 20
   * - Blind interval 8 and delay 32, CMA shift 2 for 500 updates, guard 600, MIMO shift 0 on 3
       taps within each polarization while blind, eye hand-over and tracking at 0.45 after 4
       blocks (at most 60), restart after 100 updates
     - 4 of 10
     - 1 of 10
     - 5 of 20
   * - The same blind stage with 12 frequency blocks and no eye hand-over or tracking threshold
     - 3 of 10
     - 0 of 10
     - 3 of 20
   * - The same blind stage, eye hand-over at 0.42, tracking at 0.45, restart after 200 updates,
       decision-directed shift 5, MIMO decision-directed shift 6
     - 3 of 10
     - 2 of 10
     - 5 of 20
   * - Defaults with tracking only below an eye of 0.45
     - 7 of 10
     - 0 of 10
     - 7 of 20
   * - Defaults with MIMO shift 1 on 3 taps within each polarization while blind, tracking only
       below an eye of 0.45
     - 6 of 10
     - 1 of 10
     - 7 of 20
   * - Defaults with MIMO adaptation while blind on 7 taps within each polarization
     - 7 of 10
     - 2 of 10
     - 9 of 20
   * - The same on 5 taps
     - 8 of 10
     - 3 of 10
     - 11 of 20
   * - The same on 3 taps
     - 7 of 10
     - 3 of 10
     - 10 of 20
   * - 7 taps within each polarization, MIMO shift 2
     - 8 of 10
     - 2 of 10
     - 10 of 20
   * - 5 taps within each polarization, MIMO shift 2 (defaults)
     - 9 of 10
     - 3 of 10
     - 12 of 20
   * - 5 taps within each polarization, MIMO shift 1
     - 7 of 10
     - 2 of 10
     - 9 of 20
   * - 5 taps of all 16 filters, MIMO shift 2
     - 5 of 10
     - 1 of 10
     - 6 of 20
   * - CMA 60, then radius-directed 100 at shift 3
     - 0 of 10
     - 0 of 10
     - 0 of 20 (18 words more than 1e-3 of the symbol rate off)
   * - Decision-directed and MIMO decision-directed shift 6
     - 8 of 10
     - 1 of 10
     - 9 of 20
   * - CMA 200, 8 frequency blocks
     - 8 of 10
     - 2 of 10
     - 10 of 20
   * - CMA shift 1
     - 2 of 10
     - 0 of 10
     - 2 of 20
   * - Restart after 100 updates without lock
     - 9 of 10
     - 3 of 10
     - 12 of 20
   * - 9 butterfly taps while blind
     - 8 of 10
     - 2 of 10
     - 10 of 20
   * - MIMO decision-directed shift 8
     - 8 of 10
     - 2 of 10
     - 10 of 20
   * - Decision-directed and data-aided shift 8
     - 8 of 10
     - 2 of 10
     - 10 of 20
   * - Guard for the first 100 updates
     - 8 of 10
     - 1 of 10
     - 9 of 20
   * - CMA 120
     - 7 of 10
     - 0 of 10
     - 7 of 20
   * - MIMO decision-directed adaptation within each polarization only, on 5 taps or on all 15
     - 8 of 10 each
     - 2 of 10 each
     - 10 of 20 each

Decision-directed start and 64-QAM
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

These rows try the settings of the decision-directed start and the step schedules on the
64-QAM draws, with every change made under ``qam64`` so that 16-QAM kept its defaults. The
first rows ran the 20 draws 1, 3, ..., 39 and the later ones the 40 draws 1, 3, ..., 79, the
first 64-QAM draws in case order. They were run with the twin's own ``--seeds`` option, which
the make target does not pass, for example
``python3 dv/model/vn_twin_acq.py --seeds 1,3,5 --jobs 2 --cache build/targets/twin_channels
--settings '{"qam64": {"stop_go": 1}}'``. Each row names its changes from the common defaults.
Long CMA stands for 200 CMA updates at shift 2, then 3 from update 100 and 4 from update 150, 8
frequency blocks and decision-directed and MIMO decision-directed shift 8. Shift 8 alone means
both decision-directed shifts.

.. list-table:: 64-QAM draws 1 to 39
   :header-rows: 1
   :widths: 80 20

   * - Settings for 64-QAM
     - Locked
   * - Common defaults (no 64-QAM settings)
     - 4 of 20
   * - Stop-and-go
     - 3 of 20
   * - Narrow start for 50 updates
     - 2 of 20
   * - Decision gate 0.5
     - 3 of 20
   * - Decision gate 0.3
     - 2 of 20
   * - Stop-and-go and narrow start for 50 updates
     - 2 of 20
   * - CMA shift 3 from update 100
     - 6 of 20
   * - CMA shift 3 from update 80
     - 4 of 20
   * - CMA shift 3 from update 60
     - 5 of 20
   * - CMA shift 3 from update 80 and 4 from update 130
     - 4 of 20
   * - CMA and MIMO shift 3 from update 100
     - 4 of 20
   * - CMA shift 3 from update 100, tracking only below an eye of 0.5
     - 0 of 20
   * - CMA shift 3 from update 100, stop-and-go
     - 5 of 20
   * - CMA 200 updates, shift 3 from update 100 and 4 from update 160, 8 frequency blocks
     - 4 of 20

.. list-table:: 64-QAM draws 1 to 79
   :header-rows: 1
   :widths: 80 20

   * - Settings for 64-QAM
     - Locked
   * - Common defaults (no 64-QAM settings)
     - 4 of 40
   * - CMA shift 3 from update 100
     - 8 of 40
   * - CMA shift 3 from update 60
     - 7 of 40
   * - CMA shift 3 from update 100, decision-directed shift 6
     - 7 of 40
   * - CMA shift 3 from update 100, decision-directed and MIMO decision-directed shift 8
     - 9 of 40
   * - CMA shift 3 from update 100, decision-directed and MIMO decision-directed shift 9
     - 7 of 40
   * - CMA shift 3 from update 100, narrow start for 20 updates, decision gate 0.6
     - 8 of 40
   * - CMA shift 3 from update 100, stop-and-go, narrow start for 20 updates
     - 7 of 40
   * - CMA shift 3 from update 100, shift 8, narrow start for the whole stage
     - 8 of 40
   * - CMA shift 3 from update 100, shift 8, MIMO decision-directed adaptation on 5 taps within
       each polarization
     - 9 of 40
   * - CMA shift 3 from update 100, shift 8, stop-and-go
     - 9 of 40
   * - CMA shift 3 from update 100, shift 8, decision gate 1.0
     - 9 of 40
   * - CMA 120 updates, shift 3 from update 60, 8 frequency blocks, shift 8
     - 2 of 40
   * - Long CMA with 12 frequency blocks and decision-directed shift 7
     - 8 of 40
   * - Long CMA with 12 frequency blocks
     - 10 of 40
   * - Long CMA
     - 10 of 40
   * - Long CMA over 240 updates, shift 4 from update 170
     - 8 of 40
   * - Long CMA with shift 3 from update 80 and 4 from update 140, 12 frequency blocks
     - 8 of 40
   * - Long CMA over 180 updates, shift 3 from update 90 and 4 from update 140
     - 10 of 40
   * - Long CMA with 6 frequency blocks
     - 7 of 40
   * - Long CMA, MIMO shift 3 from update 100 and 4 from update 150
     - 7 of 40
   * - Long CMA, stop-and-go, decision gate 1.0, narrow start for 30 updates
     - 9 of 40
   * - Long CMA, 9 acquisition taps
     - 12 of 40
   * - Long CMA, 9 acquisition taps, decision-directed shift 7
     - 10 of 40
   * - CMA shift 3 from update 100, 9 acquisition taps, shift 8
     - 5 of 40
   * - Long CMA, 9 acquisition taps, stop-and-go
     - 12 of 40
   * - Long CMA, 9 acquisition taps, 7 MIMO taps
     - 13 of 40
   * - Long CMA, 9 acquisition taps, 9 MIMO taps
     - 13 of 40
   * - Long CMA, 9 acquisition taps, 7 MIMO taps, stop-and-go
     - 14 of 40
   * - Long CMA, 9 acquisition taps, 7 MIMO taps, narrow start for 30 updates
     - 11 of 40
   * - Long CMA, 9 acquisition taps, 7 MIMO taps, decision gate 1.0
     - 12 of 40
   * - Long CMA, 11 acquisition taps
     - 12 of 40
   * - Long CMA, 11 acquisition taps, 7 MIMO taps (defaults)
     - 14 of 40
   * - Long CMA, 11 acquisition taps, 7 MIMO taps, stop-and-go
     - 14 of 40
   * - Long CMA, 11 acquisition taps, 9 MIMO taps
     - 10 of 40
   * - Long CMA, 13 acquisition taps, 7 MIMO taps
     - 8 of 40
   * - Defaults with CMA shift 1, then 2 from update 30, 3 from 100 and 4 from 150
     - 2 of 40
   * - Defaults with CMA over 180 updates, shift 3 from update 90 and 4 from update 135
     - 11 of 40
   * - Defaults with a guard of 100 updates
     - 12 of 40

A run with ``all_slots`` (every slot in the gradient, CMA and MIMO shift 4) was stopped after
draws 1, 3, 5 and 7, none of them locked, because the twin then took 77 to 96 seconds a case.

Three of these settings were also run on the 40 16-QAM draws 0, 2, ..., 78. The common defaults
locked 36 of them, CMA shift 3 from update 100 locked 34, and the long CMA with 12 frequency
blocks locked 33, so 16-QAM keeps the common settings.

Findings
^^^^^^^^

The delay, not the interval, limits the blind stage. On case 18 with the MIMO filter frozen,
CMA at D = 96 diverged or swung at the step shifts that would make it fast (shift 0 at K = 22 or
K = 8 diverged, shift 1 at K = 22 moved between -6 and +7.5 dB), while with a blind delay of 32
vectors and K = 8 at shift 0 it reached 7.6 dB of output SNR at 2,000 symbols. CMA updated on
every symbol without delay reached 7.0 dB at the same point. At the defaults (K = 88, D = 96,
shift 2, MIMO filter adapting) the case reached 5.8 dB only at 20,000 symbols. The plan already
allows a separate delay for the blind errors (D_CMA), which need neither the phase-search
look-ahead nor the carrier path. A queue of increment sets alone, with D = 96 kept, was tried
(K = 22) and locked none of the subset.

The lock rule of that time accepted an all-zero bit stream, because it satisfies every PRBS
recursion, and a diverged equalizer produces one. The first run of the K = 22 rows showed 20 of 20 locks at
symbols near 5,000 with the frequency word still at zero, all of them on such streams. The twin
therefore counts no lock of a case whose coefficients are not finite or whose checker locked from
an all-zero seed, and prints the reason. The block's checker has since been changed to pass a
window only with 256 or more one bits and to refuse a lock on an all-zero seed (design review
23).

Without the guard, CMA put both outputs on the same polarization in several cases (on case 18
both outputs matched the transmitted X polarization at about 10 dB). With the guard the outputs
of that case stayed on different polarizations.

CMA with 7 taps stalls between 8 and 13 dB on the 16-QAM cases that were traced (0, 4 and 18) and
at about 11 dB on 64-QAM case 1, in line with the bias that PRBS data gives it. The phase search
slips at that quality. On case 18 at about 8 dB, with the coarse estimate 3e-4 of the symbol rate
off, its unwrapped phase moved by up to a full turn within 60 symbols, and decision-directed
adaptation from there made the eye worse. Most misses of the full run end with the frequency word
within 1e-3 of the symbol rate (see below), so they come from the equalizer's quality at the
hand-over more than from the coarse estimate.

On case 0 the MIMO filter, not the butterfly's step, set the pace of the blind stage. The case
was traced with the start word set to the channel's offset, so that the phase search and the eye
measure worked from the first symbol. At the former defaults the eye measure under CMA fell from
0.69 to about 0.5 over 50,000 symbols. It fell no faster with 22 or 44 times the step per vector
(blind interval 8, delay 32, CMA shift 1 or 0), got worse with MIMO shift 1, and stayed at 0.65
with the MIMO filter frozen, because the I-Q skews of that case (0.27 and -0.61 symbol) need it.
Starting the record 40,000 symbols late, with the timing settled, did not help either. With only
the three center taps of the filters within each polarization adapting at MIMO shift 0 (blind
interval 8, delay 32, CMA shift 2), the eye reached 0.42 at 20,000 symbols and the checkers
locked at symbol 24,204. A likely reason is that every free coefficient adds gradient noise, and
CMA on 16-QAM has a large error even at the best setting, so fewer coefficients allow a faster
step for the same excess error. On the subset at the former interval and delay, 5 taps at shift
2 within each polarization did best (12 of 20), and letting the cross-polarization filters adapt
as well lost half of that.

Decision-directed adaptation needs an eye measure below about 0.5 at the hand-over. On case 0
with the start word at the channel's offset, tracking off and decision-directed shift 5, it did
not converge from 0.59 (CMA 60 updates) and reached 0.38 from 0.49 (CMA 160 updates). As a
hand-over condition the eye measure did not raise the count. With a threshold of 0.5 no 64-QAM
case of the subset got below it under CMA, and on 16-QAM it handed over cases that then timed
out without lock. It can only be read once the frequency is acquired, since the phase search
cannot follow the offset before.

Fine tracking runs the word away when the eye is closed, because the phase search then slips.
With the start word at the channel's offset, case 0 ended 1.5e-2 of the symbol rate off after a
hand-over at CMA 60. Holding tracking until the eye measure fell below 0.45 lost one lock of the
subset at the former defaults. The faster blind stage through the queue (interval 8, delay 32)
locked cases 2, 4 and 12 between symbols 23,000 and 33,000, against 58,000 to 99,000 at the
former defaults, but lost most of the others, and no setting of it tried reached the 8 of 20 of
the former defaults.

On 64-QAM none of the decision-directed settings raised the count. The narrow start, the
decision gate and stop-and-go each locked as many draws as the same settings without them, or up
to two fewer. The count rose only with what improves the blind stage: a smaller CMA step late in
the stage and 11 butterfly and 7 MIMO taps while blind (4 to 14 of 40). Shortening the blind
stage to leave time for the decision-directed stage lost most locks (2 of 40 with 120 CMA
updates). On case 29 at the common defaults the eye measure stayed between 0.53 and 0.68 under
decision-directed adaptation until the checkers locked at symbol 86,260, and fell to about 0.38
only under data-aided adaptation after the lock. On case 27, which did not lock, it stayed
between 0.58 and 0.73. In these two cases the lock came from a checker window that passed at a
marginal eye (at most 128 errors in 1,024 bits), not from decision-directed convergence, and the
decision-directed stage only held the eye while the checkers hunted.

Results
^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 28 16 40 16

   * - Figure
     - Target
     - Measured
     - Make target
   * - Cases locked within 100,000 symbols in the twin, default settings (64-QAM with
       settings of its own)
     - at least 196 of 200
     - 113 of 200 (16-QAM 89 of 100, 64-QAM 24 of 100), target missed. Locks from symbol
       52,116 to 99,996 (median 72,588), the 64-QAM locks from symbol 81,072 (median 97,574)
     - ``make acquisition-twin ACQ_CASES=200 ACQ_JOBS=2``
   * - The same with the common settings for 64-QAM (the defaults before the per-format
       settings)
     - at least 196 of 200
     - 96 of 200 (16-QAM 89 of 100, 64-QAM 7 of 100). Locks from symbol 52,116 to 99,948
       (median 71,040). The same defaults locked 97 of 200 (64-QAM 8 of 100) on an earlier
       tree. The twin's code from before the per-format settings also locks 7 of the 100
       64-QAM draws on the present tree, so the difference came with another change
     - ``make acquisition-twin ACQ_CASES=200 ACQ_JOBS=2 ACQ_TWIN_SETTINGS='{"qam64": {}}'``
   * - The same with the former MIMO settings while blind (all 16 filters, all 15 taps,
       shift 3)
     - at least 196 of 200
     - 68 of 200 (16-QAM 67 of 100, 64-QAM 1 of 100). Locks from symbol 58,900 to 99,964
       (median 69,956). Measured on an earlier tree at the defaults of the time, which these
       settings restore
     - ``make acquisition-twin ACQ_CASES=200 ACQ_JOBS=2 ACQ_TWIN_SETTINGS='{"mimo_shift": 3,
       "mimo_acq_taps": 15, "mimo_acq_cross": 1, "qam64": {}}'``

Every miss of the full run at the defaults ended in the decision-directed stage of its first
attempt, because no attempt reached the 200 updates without lock that start a restart before
the record ended. The frequency error counted below is that of the word at the record's end.

.. list-table:: Misses of the full run by cause
   :header-rows: 1
   :widths: 46 18 18 18

   * - Cause
     - 16-QAM
     - 64-QAM
     - 64-QAM, earlier defaults and tree
   * - Frequency within 1e-3 of the symbol rate, equalizer not good enough to lock
     - 9
     - 67
     - 75
   * - Frequency more than 1e-3 of the symbol rate off
     - 2
     - 9
     - 17

The target is not reached in the twin, so the stage sequence and its settings are not ready for
the specification, the model or the RTL. 64-QAM limits the count. On 64-QAM case 1, traced with
the start word at the channel's offset, the eye measure stayed between 0.66 and 1.0 under CMA
and at about 0.55 under decision-directed adaptation, and 100 radius-directed updates at shift 3
after 60 of CMA brought it only to 0.58, against about 0.33 for an output SNR of 21 dB. Not
tried yet: K = 22 at a smaller step per vector than the defaults (the rows above diverged),
restarts early enough for a second attempt, and the alias restart, which no run exercised
because no attempt timed out near the edge of the frequency range.

The 64-QAM settings were chosen on draws 1 to 79, of which the full run locks 14 of 40. The
other 60 64-QAM draws lock 10, so the choice carries some selection bias. Of the 24 64-QAM
locks, 13 come after symbol 97,500 and 7 after symbol 99,800, so they hold with almost no margin
in the record.

Oracle runs
^^^^^^^^^^^

Three runs replace part of the chain with the draw's true values, to show what limits
acquisition before any setting is tuned. The oracle ``cal`` loads the first stage with the exact
inverse of the channel's I-Q skew, phase imbalance and gain imbalance at the start of every
attempt and holds it while blind. It adapts in the decision-directed stage as usual. The oracle
``freq`` holds the frequency word at the channel's offset for the whole record, so that neither
the coarse estimate nor the tracking writes it. The oracle ``both`` does both. Every other
setting is the default. The make variable ``ACQ_ORACLE`` selects the oracle, for example
``make acquisition-twin ACQ_CASES=200 ACQ_JOBS=2 ACQ_ORACLE=cal`` (the twin's own option is
``--oracle``).

.. list-table:: Draws 0 to 199 with part of the chain at the channel's values
   :header-rows: 1
   :widths: 46 18 18 18

   * - Run
     - 16-QAM
     - 64-QAM
     - Total
   * - Defaults
     - 89 of 100
     - 24 of 100
     - 113 of 200
   * - First stage at the channel's inverse (``ACQ_ORACLE=cal``)
     - 96 of 100
     - 69 of 100
     - 165 of 200
   * - Frequency word at the channel's offset (``ACQ_ORACLE=freq``)
     - 82 of 100
     - 56 of 100
     - 138 of 200
   * - Both (``ACQ_ORACLE=both``)
     - 99 of 100
     - 72 of 100
     - 171 of 200

The first stage limits acquisition most. With its inverse loaded, 64-QAM locks 69 draws instead
of 24, and all misses but one end with the frequency word within 1e-3 of the symbol rate. The
exact frequency word adds 6 draws to that. On its own it raised 64-QAM to 56 but lost 7 16-QAM
draws that the defaults lock, which was not traced further. With both oracles 28 64-QAM draws
still miss, 25 of them with a closed eye at the record's end, and the 64-QAM locks come late
(median symbol 93,758), because the blind stage of the defaults takes most of the record.

First-stage calibration
^^^^^^^^^^^^^^^^^^^^^^^

Stage 0 of the plan is modelled in ``dv/model/vn_twin_cal.py`` and runs when the setting
``cal`` is 1. It starts at the record's first vector, before the butterfly adapts, and reads the
I-Q skew of each polarization from the baud-rate tones of its I and Q tributaries, which are the
diagonal entries of the tone matrix of ``vn_twin_timing.py``. The tone sum of I over each block
is multiplied by the conjugate of the tone sum of Q, and the products are summed over the
stage's blocks. The angle of the total in turns is the skew in symbols (the channel's I skew
minus its Q skew), modulo one symbol. The magnitude of the total over the summed products of the
block powers is the tone's strength, and a polarization whose strength is below
``cal_tone_min`` is flagged weak and loaded with zero skew. Over four blocks the strength of
draws 0 to 39 lay between 0.0046 and 0.23, the weakest at a DGD of 0.48 symbol.

The first stage is then loaded per polarization with fractional delays of plus and minus half
the skew on the I and Q diagonal filters. At 2 samples per symbol that is a delay of the skew
itself in samples. The taps come from a table at steps of 1/64 sample, each entry a 15-tap
least-squares fit of the delay from 0 to 0.3 cycles per sample (the signal ends at 0.275).
The Q filter is scaled by a gain factor, and the cross filter from I to Q is -c times the I
filter, so that the I subtracted from Q is the deskewed I. The generator applies the phase
error ahead of the tributary skew (the I that leaks into Q is taken at Q's skewed instant),
which is the order this form inverts exactly. The imbalance step follows. Once per block it
adds the zero-lag I-Q correlation of the first stage's own output to c and subtracts half the
difference of the Q and I powers from the gain factor, each scaled by a power of two of the
block's I power, so that no divide is needed. The read skews, the alias choice, c and the gain
factor of both polarizations are stored, and every restart reloads the first stage from them.

A read skew s of magnitude above ``alias_skew`` has a second candidate s -/+ 1 within the 0.8
symbol of the draws. The alias schedule lists the combinations to try: none flipped, then the
polarization whose read skew lies nearest half a symbol, then the other, then both. A timeout with
the eye measure below ``alias_eye`` advances the schedule, and so does a timeout of an attempt that
an alias restart began while the schedule has an entry left. Any other restart advances the initial
butterfly state. An alias restart reruns the imbalance step from the restart vector with the
flipped polarization's cross factor at zero, and the butterfly holds its initial state until it
ends. The frequency alias of the coarse estimate is unchanged.

.. list-table:: Stage-0 settings (``DEFAULTS`` of ``vn_twin_cal.py``, part of those of ``vn_twin_acq.py``)
   :header-rows: 1
   :widths: 36 64

   * - Setting
     - Value
   * - ``cal``
     - 0 in ``DEFAULTS``, which the twin's self-tests assume, and 1 for every run of this
       section
   * - ``cal_block_log2``, ``cal_blocks``
     - 2 tone blocks of 1,024 vectors
   * - ``cal_tone_min``
     - 0.002
   * - ``cal_iq_log2``, ``cal_iq_blocks``, ``cal_iq_shift``
     - 8 imbalance blocks of 128 vectors at step shift 1, so stage 0 ends at vector 3,072
   * - ``cal_hold``
     - 0, the first stage adapts while blind from its calibration as the defaults adapt it from
       center taps (5 center taps of the filters within each polarization at shift 2). At 1 it
       is held
   * - ``alias_skew``
     - 0.2 symbol
   * - ``alias_zero``
     - 1, a polarization whose read skew has a second candidate is loaded with zero skew until
       the alias schedule flips it
   * - ``alias_eye``
     - 0.5. At 0 every timeout advances the alias schedule, and the initial state moves on
       once all combinations have been tried

On draws 0 to 39 the skew read over the two blocks was within 0.13 symbol of the channel's
(0.038 rms), against 0.084 (0.025 rms) over four blocks and 0.064 (0.019 rms) over six. Over
draws 0 to 19 with the channel's skew loaded, the imbalance step left the cross factor within
0.051 of the channel's (0.026 rms) and the gain factor within 6.1% (3.3% rms). Longer blocks
gained little, because the record's own I and Q powers differ by a few percent over such
blocks. The self-tests of ``test_twin_cal.py`` check the delays, the exact inverse, the skew
read with its alias and the nudges on generated records, and the staging of stage 0 on a short
QPSK case.

Stage 0 and the short blind loop on draws 0 to 19
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Each row ran draws 0 to 19 with the twin's own options, for example
``python3 dv/model/vn_twin_acq.py --cases 20 --jobs 2 --cache build/targets/twin_channels
--settings '{"cal": 1}'``. Rows with stage 0 name its blocks, and those without it use the
oracle ``cal``. A row's 64-QAM settings replace the 64-QAM defaults where it names them.

.. list-table::
   :header-rows: 1
   :widths: 64 12 12 12

   * - Settings
     - 16-QAM
     - 64-QAM
     - Total
   * - Oracle ``cal`` at the defaults
     - 10 of 10
     - 4 of 10
     - 14 of 20
   * - Oracle ``cal``, CMA 100 updates (64-QAM 120, shift 3 from update 60 and 4 from 90)
     - 8 of 10
     - 2 of 10
     - 10 of 20
   * - Oracle ``cal``, blind interval 8 and delay 32, CMA shift 0 for 400 updates, or shift 1
       for 600, or shift 2 for 1,000 (64-QAM the same, without step schedule)
     - 3, 5 and 6 of 10
     - 0 of 10 each
     - 3, 5 and 6 of 20
   * - The same at shift 1 for 600 updates with a restart after 40 updates without lock
     - 6 of 10
     - 0 of 10
     - 6 of 20
   * - Oracle ``cal``, blind interval 8 and delay 32, CMA shift 0, then 1 from update 100 and 2
       from 200 over 400 updates (64-QAM then 3 from 450 and 4 from 700 over 900), restart after
       60 updates
     - 3 of 10
     - 2 of 10
     - 5 of 20
   * - Stage 0 with 4 tone blocks of 128 vectors and 12 imbalance blocks at shift 2, blind
       interval 8 and delay 32, CMA shift 0, 1 or 2 for 400 updates (64-QAM 600)
     - 4, 5 and 6 of 10
     - 0 of 10 each
     - 4, 5 and 6 of 20
   * - Stage 0 with 3 tone blocks of 1,024 vectors, blind interval 8 and delay 32, CMA 200 at shift 2 (64-QAM 300,
       shift 3 from 150 and 4 from 225), 8 frequency blocks, restart after 30 updates, every
       timeout advancing the alias schedule
     - 6 of 10
     - 0 of 10
     - 6 of 20
   * - Stage 0 (2 tone blocks of 1,024 vectors), first stage held while blind, CMA 130 (64-QAM 170, shift 3
       from update 85 and 4 from 130), no zero skew for an ambiguous read
     - 5 of 10
     - 3 of 10
     - 8 of 20
   * - The same with the first stage adapting while blind
     - 6 of 10
     - 3 of 10
     - 9 of 20
   * - The same with zero skew for an ambiguous read
     - 8 of 10
     - 5 of 10
     - 13 of 20
   * - The same with CMA 160 and the 64-QAM defaults (stage-0 defaults)
     - 9 of 10
     - 3 of 10
     - 12 of 20

The short blind loop did not raise the count in any run, even with the first stage at the
channel's inverse. It opens the eye quickly, but the decision-directed stage does not converge
from there while the timing loop still walks (see Timing walk and the blind stage). On draw 0
with the oracle ``cal``, CMA at interval 8, delay 32 and shift 0 to 2, both checkers locked
during the frequency acquisition stage at vector 3,909 with an eye measure between 0.4 and 0.5,
and lost lock about 1,000 vectors into the decision-directed stage. With the frequency word also
held at the channel's offset, the eye measure rose from 0.46 to 0.54 over the first 12
data-aided updates before the checker of Y lost lock. Decision-directed tracking then ran the
word away to 6.6e-3 of the symbol rate. A slower tracking gain, a smaller decision-directed
step, a frozen first stage or tracking that waits for the eye each left the draw unlocked. The
stage-0 runs therefore keep the blind stage at K = 88 and D = 96, where no restart fits in the
record, so the alias schedule is built but not exercised by these runs.

Timing walk and the blind stage
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

This study ran on the walk of records with HOLD clear as it was before the held timing, when such
records started on input sample 0 and had no provisional rate. A record with HOLD clear now runs
the held pull-in and walks from the handover phase to TARGET, both within about half a turn of
the start, and the study was not repeated.

The decision-directed stage fails after the short blind loop because the timing loop has not
settled when it starts. After the pull-in the target of the timing loop walks from the phase at
the hand-over to half a symbol at 2**-14 turn per vector, which is the walk that the derived ramp
shift gives at 2 samples per symbol with the largest clamp. A walk of up to 0.9 symbol then takes
up to about 15,000 vectors. On draws 0 to 18 it ended between vectors 3,487 and 14,151. The
butterfly must follow the sampling phase while it walks. CMA follows it only in part, and a
decision-directed stage at K = 88 and D = 96 that starts during the walk does not converge.

.. list-table:: Timing of draw 0 (+169 ppm) against the channel's clock, walk ending at vector 13,580
   :header-rows: 1
   :widths: 50 50

   * - Vector
     - Timing in symbols
   * - 1,000
     - -0.239
   * - 4,000
     - -0.044
   * - 7,000
     - 0.129
   * - 10,000
     - 0.309
   * - 13,000
     - 0.476
   * - 14,000 to 24,000
     - 0.511 to 0.541

Draw 0 was run with both oracles, so that neither the first stage nor the frequency word could
fail, and with the short blind loop (interval 8, delay 32). The eye measure below is the mean of
the twin's trace (``Case.trace``) over 800 vectors.

.. list-table:: Draw 0 with both oracles
   :header-rows: 1
   :widths: 40 20 40

   * - Blind stage
     - Decision-directed from vector
     - Result
   * - Short loop, CMA shift 1, then 2 from update 150 and 3 from update 300, 600 updates
     - 6,943
     - no lock, the eye measure 0.48 at the start of the stage and 0.61 at the record's end
   * - The same over 1,800 updates
     - 16,671
     - locked at symbol 72,940
   * - Short loop, CMA shift 2, then 3 from update 300 and 4 from update 600, 1,800 updates
     - 16,671
     - locked at symbol 61,468
   * - Defaults (K = 88, D = 96, 160 updates)
     - 17,519
     - locked at symbol 75,764

Under CMA with the first schedule the eye measure fell from 0.65 to 0.36 by vector 4,000, rose
again to 0.63 at vector 13,600 while the timing walked, and fell to 0.43 in the frequency stage
once the walk had ended. The first row is the failure that the runs of the previous section
report. ``make acquisition-twin ACQ_CASES=1 ACQ_JOBS=1 ACQ_ORACLE=both`` with the row's settings
in ``ACQ_TWIN_SETTINGS`` reproduces the lock symbols.

Three settings of the twin follow from this. With ``blind_until`` the blind CMA stage does not
end before that vector of the record, and with ``blind_settle`` (at least 0) not before that
many vectors after the walk of the timing target has ended. The timing twin records the vector
at which the target reaches its final value, and the front end cache keeps it. The block has no
such status yet, so ``blind_settle`` stands for a status bit of the timing loop. A
``timing_ramp_shift`` other than 0 replaces the derived walk in the front end of the twin
(each value has its own cache files), and the timing twin takes block settings for the draws
through its own ``--settings`` option, which ``make timing-twin`` does not pass. At 200 ppm the clamp leaves about 1.8e-4 symbol per vector
for the walk, so a ramp shift of 13 (1.2e-4) is the fastest that fits.

.. list-table:: Draws 0 to 19 with the blind stage held or the walk sped up
   :header-rows: 1
   :widths: 64 12 12 12

   * - Settings (stage 0 on in every row)
     - 16-QAM
     - 64-QAM
     - Total
   * - Stage-0 defaults
     - 9 of 10
     - 3 of 10
     - 12 of 20
   * - Short loop, CMA shift 2, then 3 from update 300 and 4 from 600, held to vector 13,000, 8
       frequency blocks, zero skew for an ambiguous read, 64-QAM without step schedule. Stopped
       after draws 0 to 13, of which the defaults lock 7
     - 4 of 7
     - 0 of 7
     - 4 of 14
   * - The same with the nearer candidate for an ambiguous read
     - 4 of 7
     - 1 of 7
     - 5 of 14
   * - Short loop as above over 150 updates, held to vector 13,000, 4 frequency blocks, restart
       after 16 updates without lock, nearer candidate first
     - 6 of 10
     - 0 of 10
     - 6 of 20
   * - Short loop, CMA shift 1, then 2 from update 150 and 3 from 300, 400 updates, held to the
       end of the walk, 8 frequency blocks, restart after 24 updates, nearer candidate first,
       every timeout advancing the alias schedule. Stopped after draws 0 to 13
     - 4 of 7
     - 0 of 7
     - 4 of 14
   * - The same with restart after 30 updates and the alias schedule advanced by an open eye
       (``alias_eye`` 0.5). Stopped after draws 0 to 16, of which the defaults lock 9
     - 5 of 9
     - 1 of 8
     - 6 of 17
   * - K = 88 and D = 96, CMA over 100 updates (64-QAM 130, shift 3 from update 65 and 4 from
       100), held to the end of the walk
     - 9 of 10
     - 2 of 10
     - 11 of 20
   * - Ramp shift 13 (the walk twice as fast), K = 88 and D = 96, CMA over 100 updates (64-QAM as
       above), held to the end of the walk. Stopped after draws 0 to 7, of which the defaults
       lock 6
     - 3 of 4
     - 0 of 4
     - 3 of 8

The short loop with restarts locked the draws with a short walk early (draws 2 and 4 at symbol
27,156), but its restarts rarely locked. A restart's blind stage of 400 updates at the short loop
ended with the eye closed in most draws, and the frequency word at the record's end was then up
to 0.29 of the symbol rate off. Holding the blind stage at K = 88 to the end of the walk moved the 16-QAM locks
from a median of symbol 84,020 to 64,932 on these draws without raising the count.

A ramp shift of 13 kept the count within one symbol without a slip on draws 0 to 19 (worst count
error 0.530, worst jitter 0.051 symbol rms, ``python3 dv/model/vn_twin_timing.py --cases 20
--jobs 2 --settings '{"timing_ramp_shift": 13}'``), but it did not help acquisition. Every other
row can be reproduced with ``make acquisition-twin ACQ_CASES=20 ACQ_JOBS=2`` and its settings in
``ACQ_TWIN_SETTINGS``.

When these rows ran, the specification of the adaptation engine allowed a blind delay of 96 only
and a blind interval of at least 88. It now also has the short blind loop, with a delay of 32 and
an interval of at least 8 while the first stage is held or frozen (Adaptation, section Intervals
and updates). The rows above let the first stage adapt while blind, so they still do not describe
a setting of the block. At K = 88 and D = 96 the blind stage alone takes most of the record, no
restart fits, and the alias schedule is not exercised. The nearer candidate then loses the draws
whose skew lies beyond half a symbol, which is why the defaults keep zero skew for an ambiguous
read.

.. list-table:: Length of an attempt in vectors (a record of 100,000 symbols has 25,000)
   :header-rows: 1
   :widths: 40 30 30

   * - Part
     - Defaults, 16-QAM (64-QAM)
     - Short loop of the rows above
   * - Stage 0 at the record start
     - 3,072
     - 3,072
   * - Imbalance step of an alias restart
     - 1,024
     - 1,024
   * - Blind stage
     - 14,080 (17,600)
     - 3,200, or to the end of the walk in the first attempt
   * - Frequency stage
     - 3,072 (2,048)
     - 2,048
   * - Decision-directed stage before a timeout
     - 17,600
     - 2,112 to 2,640

At the defaults the first attempt reaches the decision-directed stage at vector 20,224 (64-QAM
22,720), and a restart needs at least 18,176 vectors, so no stage-3 timeout lets a second attempt
fit. The schedule of four attempts that the alias order needs (see Results with stage 0) must fit
after the walk, which can end as late as vector 15,000. Four attempts of the short loop then get
about 2,500 vectors each, less than the blind and frequency stages of one attempt, so the worst
schedule fits only with a shorter walk or a shorter attempt than any tried here.

Short blind loop of the engine
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The engine's short loop runs the blind stages at a delay of 32 vectors and an interval of at least
8, with the first stage held (``cal`` and ``cal_hold`` both 1) or frozen. The twin keeps the
engine's timing (Adaptation, section Intervals and updates). The increments of a short update
take effect 32 vectors after it and its decision 96 vectors after it, the controller passes over
the short updates while a decision is pending, a restart loads the guard counter at its vector w,
and the interval follows the stage in effect at each vector. The rows marked earlier timing were
measured with a twin that applied the decisions of a short update 32 vectors after it. Each row
ran draws 0 to 39 with ``make acquisition-twin ACQ_CASES=40 ACQ_JOBS=2`` and the row's settings
in ``ACQ_TWIN_SETTINGS``. The short loop keeps the blind span of the defaults in vectors. CMA
runs over 1,760 updates (64-QAM 2,200, shift 3 from update 1,100 and 4 from 1,650) and the guard
over 660, at the defaults' shifts, because the increment is the gradient summed over the interval
and its rate per vector does not depend on K.

.. list-table:: Draws 0 to 39 with stage 0
   :header-rows: 1
   :widths: 52 16 16 16

   * - Settings
     - 16-QAM
     - 64-QAM
     - Total
   * - Stage-0 defaults (``{"cal": 1}``)
     - 19 of 20
     - 5 of 20
     - 24 of 40
   * - First stage held (``cal_hold`` 1), K = 88 and D = 96
     - 3 of 20
     - 2 of 20
     - 5 of 40
   * - Short loop, K = 8 and D = 32, first stage held, earlier timing
     - 4 of 20
     - 2 of 20
     - 6 of 40
   * - The same with the nearer candidate for an ambiguous read (``alias_zero`` 0), earlier
       timing
     - 13 of 20
     - 5 of 20
     - 18 of 40
   * - Short loop, K = 8 and D = 32, first stage held, the engine's timing
     - 5 of 20
     - 2 of 20
     - 7 of 40
   * - The same with the nearer candidate for an ambiguous read, the engine's timing
     - 12 of 20
     - 5 of 20
     - 17 of 40

.. list-table:: Misses on draws 0 to 39 by loaded skew, frequency word and eye at the record's end
   :header-rows: 1
   :widths: 16 16 16 13 13 13 13

   * - Loaded skew
     - Frequency word
     - Eye
     - Defaults
     - Held
     - Short loop, earlier timing
     - Short loop, nearer candidate, earlier timing
   * - Right
     - Within 1e-3
     - Open
     - 0 / 0
     - 2 / 0
     - 1 / 0
     - 0 / 0
   * - Right
     - Within 1e-3
     - Closed
     - 0 / 3
     - 0 / 2
     - 0 / 3
     - 0 / 6
   * - Right
     - Off
     - Closed
     - 0 / 1
     - 0 / 1
     - 0 / 0
     - 0 / 2
   * - Zero
     - Within 1e-3
     - Open
     - 0 / 0
     - 1 / 0
     - 2 / 0
     - 0 / 0
   * - Zero
     - Within 1e-3
     - Closed
     - 0 / 7
     - 5 / 5
     - 5 / 3
     - 0 / 0
   * - Zero
     - Off
     - Closed
     - 1 / 3
     - 9 / 9
     - 8 / 11
     - 0 / 0
   * - Wrong
     - Within 1e-3
     - Closed
     - 0 / 0
     - 0 / 0
     - 0 / 0
     - 2 / 1
   * - Wrong
     - Off
     - Closed
     - 0 / 1
     - 0 / 1
     - 0 / 1
     - 5 / 6
   * - All
     -
     -
     - 1 / 15
     - 17 / 18
     - 16 / 18
     - 7 / 15

.. list-table:: Misses of the short-loop rows with the engine's timing on draws 0 to 39
   :header-rows: 1
   :widths: 22 22 20 18 18

   * - Loaded skew
     - Frequency word
     - Eye
     - Short loop
     - Short loop, nearer candidate
   * - Right
     - Within 1e-3
     - Open
     - 0 / 0
     - 1 / 0
   * - Right
     - Within 1e-3
     - Closed
     - 0 / 3
     - 0 / 7
   * - Right
     - Off
     - Closed
     - 0 / 0
     - 0 / 1
   * - Zero
     - Within 1e-3
     - Open
     - 2 / 0
     - 0 / 0
   * - Zero
     - Within 1e-3
     - Closed
     - 6 / 4
     - 0 / 0
   * - Zero
     - Off
     - Closed
     - 7 / 10
     - 0 / 0
   * - Wrong
     - Within 1e-3
     - Closed
     - 0 / 0
     - 2 / 0
   * - Wrong
     - Off
     - Closed
     - 0 / 1
     - 5 / 7
   * - All
     -
     -
     - 15 / 18
     - 8 / 15

The cells give 16-QAM / 64-QAM misses, classed as in Results with stage 0. The eye is the mean
measure of the last 8 updates. Holding the first stage loses most draws whether the blind loop
is long or short (5 and 6 of 40 against 24). With zero skew loaded for an ambiguous read, which
more than half of the polarizations have, a held first stage never learns the I-Q pairing,
and 29 of the misses of either run carry such a zero. The frequency word was also off in 20 of
them, against 6 at the defaults. With the nearer candidate loaded the short loop locks 18 of 40
and its locks come earlier (median symbol 77,880 against 84,728 over all locks), but 14 misses carry the
wrong candidate, which only alias restarts could correct, and none fits in the record. The short
loop alone changed the count by one draw (6 against 5 of 40, both with the first stage held).

With the engine's timing the short loop locks 7 of 40 (16-QAM 5, 64-QAM 2), one 16-QAM draw
more than with the earlier timing, and 17 of 40 with the nearer candidate, one 16-QAM draw
fewer. The miss classes barely move. Of the short loop's misses 29 carry a zero, 17 of them with
the frequency word off, and 14 misses with the nearer candidate carry the wrong one. The harness
gives skew 15 16-QAM and 15 64-QAM and closed eye 3 64-QAM for the short loop, and skew 7 16-QAM
and 7 64-QAM, closed eye 7 64-QAM, open eye 1 16-QAM and frequency 1 64-QAM with the nearer
candidate. Every case of both runs ended in its first attempt. No run gained on the subset, so
no 200-draw run was made and the defaults stay at K = 88 and D = 96. The settings of the
short-loop rows, as ``ACQ_TWIN_SETTINGS``, are
``{"cal": 1, "cal_hold": 1, "blind_interval": 8, "blind_delay": 32, "cma_limit": 1760,
"guard_updates": 660, "qam64": {"acq_taps": 11, "mimo_acq_taps": 7, "cma_limit": 2200,
"cma_steps": [[1100, 3], [1650, 4]], "foe_blocks": 8, "dd_shift": 8, "mimo_dd_shift": 8}}``,
with ``"alias_zero": 0`` added for the rows with the nearer candidate.

Results with stage 0
^^^^^^^^^^^^^^^^^^^^

The stage-0 defaults are the twin's ``DEFAULTS`` with ``cal`` set to 1. They were chosen on
draws 0 to 199 and then run once on draws 200 to 399, which no setting was tuned on. Stage 0 took
3,072 vectors and the blind stage 14,080 (64-QAM 17,600), so no attempt timed out before the
record's end and every miss below ended in the decision-directed stage of its first attempt.
The eye measure of the miss tables is that of the record's last 8 updates.

The first four rows of the table below were measured on an earlier tree. On the present tree the
same defaults and the same command give other counts, listed in the rows marked present tree. On
draws 0 to 19 both trees give the same result case by case. The committed model files that the
twin reads have not changed since the earlier figures were recorded, and the cause of the
difference was not found.

.. list-table::
   :header-rows: 1
   :widths: 34 16 34 16

   * - Figure
     - Target
     - Measured
     - Make target
   * - Draws 0 to 199 locked within 100,000 symbols in the twin, stage-0 defaults
     - at least 196 of 200
     - 134 of 200 (16-QAM 85 of 100, 64-QAM 49 of 100), target missed. Locks from symbol 62,356
       (median 80,452), the 64-QAM locks from symbol 89,036 (median 98,024)
     - ``make acquisition-twin ACQ_CASES=200 ACQ_JOBS=2 ACQ_TWIN_SETTINGS='{"cal": 1}'``
   * - Draws 200 to 399, the same defaults
     - at least 196 of 200
     - 122 of 200 (16-QAM 87 of 100, 64-QAM 35 of 100), target missed. Locks from symbol
       60,396 (median 83,536), the 64-QAM locks from symbol 88,072 (median 98,668)
     - ``make acquisition-twin ACQ_CASES=200 ACQ_FIRST=200 ACQ_JOBS=2
       ACQ_TWIN_SETTINGS='{"cal": 1}'``
   * - Draws 0 to 199 without stage 0, on the same tree
     - at least 196 of 200
     - 134 of 200 (16-QAM 81 of 100, 64-QAM 53 of 100), target missed. The same count as
       with stage 0, which gains 4 16-QAM draws and loses 4 64-QAM draws
     - ``make acquisition-twin ACQ_CASES=200 ACQ_JOBS=2``
   * - Draws 0 to 199, stage-0 defaults with ``alias_skew`` 0.3 and the 64-QAM CMA over 170
       updates (shift 3 from update 85 and 4 from 130)
     - at least 196 of 200
     - 128 of 200 (16-QAM 83 of 100, 64-QAM 45 of 100)
     - ``ACQ_TWIN_SETTINGS='{"cal": 1, "alias_skew": 0.3, "qam64": {"acq_taps": 11,
       "mimo_acq_taps": 7, "cma_limit": 170, "cma_steps": [[85, 3], [130, 4]], "foe_blocks": 8,
       "dd_shift": 8, "mimo_dd_shift": 8}}'``
   * - Draws 0 to 199, stage-0 defaults, present tree
     - at least 196 of 200
     - 122 of 200 (16-QAM 93 of 100, 64-QAM 29 of 100), target missed. Locks from symbol 67,612
       (median 82,888), the 64-QAM locks from symbol 91,124 (median 97,268)
     - ``make acquisition-twin ACQ_CASES=200 ACQ_JOBS=2 ACQ_TWIN_SETTINGS='{"cal": 1}'``
   * - Draws 200 to 399, the same defaults, present tree
     - at least 196 of 200
     - 122 of 200 (16-QAM 87 of 100, 64-QAM 35 of 100), target missed, with the same count and
       miss classes as on the earlier tree. Locks from symbol 60,396 (median 83,536),
       the 64-QAM locks from symbol 88,072 (median 98,668)
     - ``make acquisition-twin ACQ_CASES=200 ACQ_FIRST=200 ACQ_JOBS=2
       ACQ_TWIN_SETTINGS='{"cal": 1}'``
   * - Draws 0 to 199 without stage 0, present tree
     - at least 196 of 200
     - 109 of 200 (16-QAM 88 of 100, 64-QAM 21 of 100), target missed. Locks from symbol 52,116
       (median 71,476), the 64-QAM locks from symbol 81,072 (median 96,628). Stage 0 gains 13
       draws on this tree
     - ``make acquisition-twin ACQ_CASES=200 ACQ_JOBS=2``
   * - Draws 200 to 399 without stage 0, present tree
     - at least 196 of 200
     - 117 of 200 (16-QAM 89 of 100, 64-QAM 28 of 100), target missed. Locks from symbol 52,796
       (median 71,868), the 64-QAM locks from symbol 86,752 (median 96,748). Stage 0 gains 5
       draws on this set (16-QAM loses 2, 64-QAM gains 7)
     - ``make acquisition-twin ACQ_CASES=200 ACQ_FIRST=200 ACQ_JOBS=2
       ACQ_TWIN_SETTINGS='{"cal": 0}'``
   * - Draws 0 to 199, stage-0 defaults, twin with the specification's alias rule and short-loop
       timing
     - at least 196 of 200
     - 122 of 200 (16-QAM 93 of 100, 64-QAM 29 of 100), target missed, no change against the
       present tree. Locks from symbol 67,612 (median 82,888), the 64-QAM locks from symbol
       91,124 (median 97,268). Misses by the harness's cause: skew 6 16-QAM and 56 64-QAM, open
       eye 1 16-QAM, closed eye 11 64-QAM, frequency 4 64-QAM
     - ``make acquisition-twin ACQ_CASES=200 ACQ_JOBS=2 ACQ_TWIN_SETTINGS='{"cal": 1}'``
   * - Draws 200 to 399, the same twin and defaults
     - at least 196 of 200
     - 122 of 200 (16-QAM 87 of 100, 64-QAM 35 of 100), target missed, no change against the
       present tree. Locks from symbol 60,396 (median 83,536), the 64-QAM locks from symbol
       88,072 (median 98,668). Misses by the harness's cause: skew 10 16-QAM and 45 64-QAM, open
       eye 2 16-QAM, closed eye 19 64-QAM, frequency 1 16-QAM and 1 64-QAM
     - ``make acquisition-twin ACQ_CASES=200 ACQ_FIRST=200 ACQ_JOBS=2
       ACQ_TWIN_SETTINGS='{"cal": 1}'``
   * - Draws 0 to 199, stage-0 defaults, twin with the held timing (revision 8507cca)
     - at least 196 of 200
     - 127 of 200 (16-QAM 88 of 100, 64-QAM 39 of 100), target missed. Locks from symbol 66,420
       (median 84,644), the 64-QAM locks from symbol 89,184 (median 96,876). Misses by the
       harness's cause: skew 10 16-QAM and 47 64-QAM, closed eye 12 64-QAM, frequency 1 16-QAM and
       2 64-QAM, open eye 1 16-QAM
     - ``make acquisition-twin ACQ_CASES=200 ACQ_JOBS=2 ACQ_TWIN_SETTINGS='{"cal": 1}'``
   * - Draws 0 to 199, stage-0 defaults, twin with TARGET limited to 0x4000 to 0xC000 and the
       waiting walk (design review row 52)
     - at least 196 of 200
     - 126 of 200 (16-QAM 88 of 100, 64-QAM 38 of 100), target missed. Locks from symbol 66,420
       (median 84,516), the 64-QAM locks from symbol 89,184 (median 96,824). Misses by the
       harness's cause: skew 10 16-QAM and 48 64-QAM, closed eye 12 64-QAM, frequency 1 16-QAM and
       2 64-QAM, open eye 1 16-QAM. Only draws on which the walk waits change, and one 64-QAM
       draw (123) that locked at symbol 98,964 now misses. The reference from sub-block 0 alone,
       tried and dropped, gave 113 of 200 (81 and 32)
     - ``make acquisition-twin ACQ_CASES=200 ACQ_JOBS=2 ACQ_TWIN_SETTINGS='{"cal": 1}'``

The twin's resampler output is cached under file stems of its own for each version of the timing
loop (``waitwalk`` and ``waitheld`` for the present one), so output of an earlier loop is not read
back.

A miss is classed by the skew loaded at the record's end against the channel's I-Q skew. It is
right when both polarizations lie within a quarter symbol of the channel's, zero when a
polarization with an ambiguous read was loaded with zero skew and the other is right, and wrong
otherwise. The frequency word counts as off beyond 1e-3 of the symbol rate, and the eye as open
below 0.5.

.. list-table:: Misses with the stage-0 defaults on the earlier tree
   :header-rows: 1
   :widths: 16 16 16 13 13 13 13

   * - Loaded skew
     - Frequency word
     - Eye
     - 16-QAM, 0 to 199
     - 64-QAM, 0 to 199
     - 16-QAM, 200 to 399
     - 64-QAM, 200 to 399
   * - Right
     - Within 1e-3
     - Open
     - 2
     - 2
     - 2
     - 0
   * - Right
     - Within 1e-3
     - Closed
     - 0
     - 8
     - 0
     - 20
   * - Right
     - Off
     - Open
     - 0
     - 0
     - 1
     - 0
   * - Right
     - Off
     - Closed
     - 0
     - 2
     - 0
     - 1
   * - Zero
     - Within 1e-3
     - Open
     - 5
     - 1
     - 4
     - 0
   * - Zero
     - Within 1e-3
     - Closed
     - 4
     - 23
     - 2
     - 41
   * - Zero
     - Off
     - Closed
     - 4
     - 14
     - 4
     - 3
   * - Wrong
     - Off
     - Closed
     - 0
     - 1
     - 0
     - 0
   * - All
     -
     -
     - 15
     - 51
     - 13
     - 65

.. list-table:: Misses with the stage-0 defaults on the present tree
   :header-rows: 1
   :widths: 16 16 16 13 13 13 13

   * - Loaded skew
     - Frequency word
     - Eye
     - 16-QAM, 0 to 199
     - 64-QAM, 0 to 199
     - 16-QAM, 200 to 399
     - 64-QAM, 200 to 399
   * - Right
     - Within 1e-3
     - Open
     - 1
     - 0
     - 2
     - 0
   * - Right
     - Within 1e-3
     - Closed
     - 0
     - 11
     - 0
     - 20
   * - Right
     - Off
     - Open
     - 0
     - 0
     - 1
     - 0
   * - Right
     - Off
     - Closed
     - 0
     - 4
     - 0
     - 1
   * - Zero
     - Within 1e-3
     - Open
     - 4
     - 0
     - 4
     - 0
   * - Zero
     - Within 1e-3
     - Closed
     - 0
     - 46
     - 2
     - 41
   * - Zero
     - Off
     - Closed
     - 2
     - 9
     - 4
     - 3
   * - Wrong
     - Off
     - Closed
     - 0
     - 1
     - 0
     - 0
   * - All
     -
     -
     - 7
     - 71
     - 13
     - 65

The twin with the specification's alias rule and short-loop timing gives the same counts, lock
symbols and miss classes on both sets as the present tree above. The harness's cause skew stands
for the classes zero and wrong of the table. Every case of both sets ended in its first attempt,
so no restart happened and the alias rule did not act, and the blind delay of 96 of the defaults
makes no update short.

On the present tree 61 of the 78 misses of draws 0 to 199 carry a polarization loaded with zero
skew, 55 of them 64-QAM. The walk of the timing target does not separate the 64-QAM misses. Of
the 64-QAM draws whose walk ended before vector 5,000, 8 of 22 locked, between 5,000 and 10,000
13 of 36, and after 10,000 8 of 42. The 16-QAM draws locked 93 of 100 whatever the walk.

On the earlier tree most misses carry a polarization loaded with zero skew for an ambiguous read
(51 of 66 on draws 0 to 199 and 54 of 78 on draws 200 to 399). A read skew past 0.2 symbol is
ambiguous for 56% of the polarizations of these draws, because the I-Q skew of a draw is the
difference of two uniform skews of up to 0.4 symbol. Loading zero for such a read leaves the
pairing to the blind first stage, which locked 13 of draws 0 to 19 against 9 with the nearer
candidate loaded. A schedule of alias restarts would resolve these draws only with a blind stage
short enough for several attempts in the record, which the runs above did not reach. Stage 0
also moves every lock about 12,000 symbols later, so that the 64-QAM locks that remain sit at
the record's end. On the earlier tree the twin without stage 0 locked as many of draws 0 to 199,
so stage 0 with these defaults brought no net gain there. The twin now covers the steps of stage
0, but it does not meet the acquisition target, and its settings are not ready for the
specification.

The alias schedule sets how many attempts the target needs. On the channels of draws 0 to 199
(see Accuracy of stage 0) the right skews are the first entry of the schedule, the nearer
candidates, in 133 draws, the second in 53, the third in 7 and the fourth in 7. One attempt with
the nearer candidates can therefore lock at most 133 of 200, and at least 196 needs the fourth
entry in some draws, so four attempts (three alias restarts, each with its imbalance step) must
fit in the record after the timing walk has ended. The runs above reached one restart at most.
No setting tried beat the defaults, so they are kept.

On the present tree stage 0 gains on both sets of draws, 13 draws of 0 to 199 (122 against 109)
and 5 of 200 to 399 (122 against 117), so stage 0 is to be enabled at reset (BLK_CAL.ENABLE 1).
The run with stage 0 on draws 200 to 399 was repeated on the tree of the run without it and gave
the same 122 draws with the same miss classes. The gain is a net figure. Of draws 200 to 399,
stage 0 locks 25 that miss without it and misses 20 that lock without it.
The twin's ``DEFAULTS`` keep ``cal`` at 0, which its self-tests assume, and the runs set it. Without stage 0 the 83 misses of
draws 200 to 399 ended in the decision-directed stage of the first attempt. The frequency word was
off in 7 of them (16-QAM 3, 64-QAM 4), the eye was open in 9 (16-QAM 7, 64-QAM 2) and closed in the
other 67 (16-QAM 1, 64-QAM 66).

The figures of the present tree are lower than those recorded earlier for the same draws 0 to
199. Without stage 0 the earlier tree locked 113 (the defaults of Oracle runs, measured before the
frequency delay changed) and 134 (after it), and the present tree locks 109. With stage 0 the
earlier tree locked 134 and the present tree locks 122. Draws 0 to 19 give the same result on
both trees, and the cause of the difference was not found. Every comparison of settings in this
section is therefore made on one tree.

The model files changed while this study ran. The frequency delay of ``vn_foe.py``, which the
twin takes as its own, went from 24 to 48 vectors, and draws 0 to 19 without stage 0 then
locked 11 instead of 10. The count of 113 above, the oracle run ``cal`` and, on draws 0 to 19,
its row and the two stage-0 rows with the short blind loop were measured before the change (case
0 of the oracle ``cal`` now locks at symbol 76,804 instead of 77,060). The oracle run ``freq``
and the three short-loop rows with the oracle ``cal`` started about when it was made, and every
other run followed it.

Accuracy of stage 0
^^^^^^^^^^^^^^^^^^^

``python3 dv/model/vn_twin_cal.py --cases 200 --jobs 2`` runs stage 0 of the twin at its defaults
on the channels of draws 0 to 199, taken straight from the channel generator with the clock
offset and the timing offset at zero and 14,000 symbols. It reads the skew, reads it again from
the same symbols and noise with the imbalance removed, runs the imbalance step with the candidate
nearest the channel's skew loaded, and reads the loaded skew back from the first-stage taps. The
tap readout takes the in-band group delay of the I and Q diagonal filters (0.01 to 0.25 cycle per
sample) and the least-squares ratio of the cross and Q filters to the I filter
(``tap_readout`` of ``vn_twin_cal.py``). The figures are over the 400 polarizations.

.. list-table:: Stage 0 against the channel generator's settings
   :header-rows: 1
   :widths: 52 16 16 16

   * - Figure
     - Largest
     - RMS
     - 99th percentile
   * - Read skew against the channel's I-Q skew, modulo one symbol
     - 0.179 symbol
     - 0.028 symbol
     - 0.091 symbol
   * - The same for a tone strength of at least 0.1 (314 polarizations)
     - 0.103 symbol
     - 0.024 symbol
     -
   * - The same for a tone strength below 0.03 (13 polarizations)
     - 0.179 symbol
     - 0.071 symbol
     -
   * - Read skew moved by the gain and phase imbalance
     - 0.021 symbol
     - 0.0033 symbol
     -
   * - Cross factor c against the tangent of the phase error
     - 0.125
     - 0.025
     -
   * - Gain factor against the channel's, relative
     - 6.3 %
     - 2.2 %
     -
   * - Skew read back from the first-stage taps against the loaded skew
     - 0.0078 symbol
     - 0.0046 symbol
     -

The largest read error came from draw 38, with a DGD of 0.48 symbol and a tone strength of
0.021. The weakest strength was 0.0098, above ``cal_tone_min``, so no polarization was flagged
weak. The cross and gain errors include the effect of the read skew's own error, because the
loaded delay is the read one. The tap readout is limited by the table's step of 1/64 sample
(1/128 symbol), and it holds only while the first stage keeps its calibration. Once the first
stage adapts, the taps carry a common delay, gain and rotation that the butterfly shares. The
acquisition twin prints the skew read from the first stage's taps at the record's end for every
locked draw. On the 109 draws of 0 to 199 that locked without stage 0, where the first stage
learned the skew from center taps, that readout lay within 0.356 symbol of the channel's skew
(0.116 rms, 90th percentile 0.189) over the 218 polarizations. On the 122 draws of 200 to 399
that locked with stage 0 it lay within 0.382 symbol (0.110 rms, 90th percentile 0.188) over 244
polarizations. These figures include the polarizations loaded with zero skew for an ambiguous
read.

A skew s beyond half a symbol reads as r = s -/+ 1 plus the read error e, and it has its second
candidate only when the magnitude of r exceeds ``alias_skew``. The guaranteed I-Q skew range is
therefore a magnitude of 1 - ``alias_skew`` - max(e), which is 0.62 symbol at an ``alias_skew`` of
0.2 and the largest read error above, not the 0.8 symbol of the draws. On draws 0 to 199 every
one of the 72 polarizations beyond half a symbol (in 65 draws) still read above 0.2, so the right
skew was among the candidates of every draw. Of the 400 polarizations, 238 had an ambiguous read.

Held timing and the attempt budget
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The twin runs below try five changes to the block's acquisition. The raised phase-search limit,
the nearer candidate, the blind start after the handover and the held timing (with a provisional
rate in the pull-in, HOLD at its reset value) are in the block. The attempt budget at the records'
settings is not. The changes are: the timing target is held from the handover, the phase
search clips each error part at 127 instead of 31, an ambiguous skew read is loaded as its nearer
candidate and never as zero, blind adaptation starts only after the handover of the pull-in, and one
attempt (the imbalance step of an alias restart, blind, frequency acquisition and decision-directed
up to the lock timeout) takes at most 5,400 vectors. Stage 0 ends by vector 3,072, so stage 0 and
four attempts fit in the 25,000 vectors of a record. The twin has a setting for each change. All are
off in ``DEFAULTS`` and every run below sets them. The blind stage of the twin starts after stage 0,
at vector 3,072, which lies after the handover at vector 831 in every run below.

.. list-table:: Settings of the twin for the changed acquisition
   :header-rows: 1
   :widths: 30 70

   * - Setting
     - Effect
   * - ``timing_hold``
     - 1 holds the target at the phase of the handover vector h, or walks it back to three
       eighths of a turn when it lies beyond, and 0 walks it to TARGET. Either
       way the loop follows the resampler specification (Closed timing loop, sections Pull-in,
       Handover and Tracking), with output sample 0 half a symbol in, a provisional rate from
       vector v_p and a residual rate from the sub-blocks after v_p
   * - ``timing_pull_blocks``
     - Sub-blocks of the pull-in in place of the draw's (0 keeps the draw's reset value, 12 since
       the reset value changed from 8)
   * - ``bps_limit``
     - Limit of each error part of the phase search's distances in 1/32 of the level unit, as in
       the block: ``None`` (unlimited, the default), 31 or 127
   * - ``blind_interval``, ``blind_delay``
     - 8 and 32 run the blind stages in the short loop, with the first stage adapting from the
       blind error mapped back through the butterfly's center taps on ``mimo_acq_taps`` taps
       when ``cal_hold`` is 0
   * - ``alias_zero``, ``alias_eye``
     - ``alias_zero`` 0 loads the nearer candidate (the read skew) first, ``alias_eye`` 0 moves
       the alias schedule on at every timeout

The twin's loop follows the specification in double precision. Each sub-block sum and the reference
are scaled to the same largest part where the block applies ``norm16``, and the rates, the phases
and the target are not rounded. The draws then took 8 sub-blocks at a lag of 4, for which no pair of
sub-blocks lies wholly after v_p = 256, so the residual rate is 0 and the rate is the provisional
one, a single product at a lag of 2. On draws 7 and 10 that rate was 193 and 275 ppm off. Every run
below therefore sets the specification's reset value of 12 sub-blocks (``timing_pull_blocks`` 12, h
= 831), which brought these two draws to 22 and 72 ppm. The provisional rate stays that single
product, and its error of up to 275 ppm exceeds the 113 ppm that the specification allows it at 220
ppm. With 12 sub-blocks, ``python3 dv/model/vn_twin_timing.py --cases 40 --jobs 3 --settings
'{"timing_hold": 1, "timing_pull_blocks": 12}'`` keeps the count within one symbol and the timing
within half a symbol of the start on all of draws 0 to 39 (worst count 0.84 symbol under, draw 12,
33 seconds). A held target that never walks back from beyond three eighths of a turn misses 4 of
them: draws 10 and 37 miss the count (1.09 and 1.01 symbols off), and the timing of draws 13 and
38 ends more than half a symbol from the start. The walk keeps all 200 draws within. On draw 0
the timing stays within 0.07 symbol of its handover value to the record's end, where the walk
moves it by 0.20 symbol, back to TARGET. Before the specification was available the twin used a
provisional rate of its own (from six sub-blocks at half the lag), which is not kept, and no
result below used it.

On the clean QPSK records of ``pull_range_held`` the residual rate reads against the error that
the provisional rate left. At +220 ppm r_a reads 204.1 ppm and r2 -18.4 ppm where 15.9 ppm was
left, and at -220 ppm -187.4 and -2.7 ppm where -32.6 ppm was left, so r misses by 34.4 and 30.0
ppm in the model, the RTL and the twin's held loop alike (188.1 and -193.7 ppm there). The timing
of these records drifts after v_p by exactly the offset less r_a, so the correction itself is
right. Over ten records (``pull_range_held`` 0 to 3, ``pull_count`` 0 to 3, ``loop_ppm`` 0 and 1)
the error of r2 lies between -12 and -35 ppm at positive offsets and between +10 and +34 ppm at
negative ones, while the lag sum over the whole pull-in reads within 8.3 ppm of the offset on the
same records with the loop open. With r_a forced in the model to the exact offset, r2 of the first
two records reads -38.0 and +32.8 ppm, with r_a at half the offset +3.5 and -2.8 ppm, and with r_a
at 0 -4.9 and +7.5 ppm. Residual lags of 2, 6 and 7 sub-blocks leave errors of one sign too, at
most 22 ppm with lag 7.

The cause is the delay error of the cubic interpolator at the band edge. At 2 samples per symbol
the step is 1.0 before v_p, so every output sample sits on an input sample. The provisional
correction moves the step off 1.0, the fraction then sweeps (0 to 0.84 over sub-blocks 4 to 11 of
record 0), and the phase of the band-edge product follows the interpolator's phase error, which
is 0 at fractions 0 and 0.5 and reaches -0.0237 and +0.0237 turn at 0.25 and 0.75. This was
measured on copies of the model's resampler patched at run time, outside the tree, with no RTL
run. With the cubic replaced by a 64-tap windowed sinc and nothing else changed, the error of r on
``pull_range_held`` records 0 and 1 falls from -34.3 and +30.0 ppm to -4.9 and +1.9 ppm, and in
the twin's held loop from -31.9 and +26.3 to -4.8 and +2.1 ppm. The phase of each sub-block's sum
against the sinc run follows the computed error within 0.002 turn, and the bias of r2 computed
from those errors is -29.0 and +25.3 ppm against -29.5 and +28.1 ppm measured. The bias depends
on r_a, not on the offset, and changes sign near 125 ppm (computed -30.8 ppm at r_a = 220 ppm, -12.1
at 150, +6.2 at 100 and +11.4 at 50). The anti-alias filter (the identity at a ratio of 1.0), the
tone formation (a real response product for the pairs f and Rs - f), the sub-block of v_p (v_p is
the first vector of sub-block 4) and a step change within a lag were ruled out the same way.
Lagrange interpolators of 4, 6 and 8 points leave -17.5, -9.9 and -7.3 ppm on record 0.

A correction of rho_a and rho2 by the interpolator's band-edge error at the fractions of each
sub-block's centre vector (a 32-entry table, odd about one half, and a gain of the step) brought
the error of r in the model copy to -2.0 and +1.9 ppm on records 0 and 1 and changed nothing beyond
noise at -100, 0 and +100 ppm or at 1.25, 4 and 8 samples per symbol. It is not in the
specification, the model or the RTL, so ``pull_range_held`` stays a known failure.

At exactly 8 and 1.25 samples per symbol the step already sits at its limit. Where noise gives r_a
the sign that would push the step past it, the NCO clamp drops the provisional correction while r
= r_a + r2 still counts r_a, which left errors of +37, +38 and -34 ppm on three seeds in the model
copy (-3.1, +3.8 and +2.8 ppm with the rate of the step actually taken). No test of the tree
covers this case.

``make acquisition-twin`` prints after each case where stage 0 and each stage of each attempt end
(``ACQ_STAGES=1``, the default), and after the summary the longest stage 0, the lengths of the
attempts that ended in a restart and those of the last attempts up to their lock timeout against the
budget of 3,072 and 5,400 vectors. An attempt that has not reached the decision-directed stage at
the record's end has no length.

.. list-table:: Draws 0 to 39 (20 of each format) with the changed acquisition
   :header-rows: 1
   :widths: 52 16 16 16

   * - Configuration and oracle
     - 16-QAM
     - 64-QAM
     - Total
   * - Walk of the timing target (stage-0 defaults), no oracle
     - 19 of 20
     - 5 of 20
     - 24 of 40
   * - Held timing, no oracle
     - 16 of 20
     - 6 of 20
     - 22 of 40
   * - Held timing, ``cal``
     - 18 of 20
     - 13 of 20
     - 31 of 40
   * - Held timing, ``freq``
     - 16 of 20
     - 9 of 20
     - 25 of 40
   * - Held timing, ``both``
     - 19 of 20
     - 13 of 20
     - 32 of 40
   * - Held timing, phase-search limit 31, no oracle
     - 15 of 20
     - 0 of 20
     - 15 of 40
   * - Held timing, phase-search limit 31, ``cal``
     - 18 of 20
     - 7 of 20
     - 25 of 40
   * - Held timing, phase-search limit 31, ``freq``
     - 16 of 20
     - 2 of 20
     - 18 of 40
   * - Held timing, phase-search limit 31, ``both``
     - 18 of 20
     - 8 of 20
     - 26 of 40
   * - Held timing, phase-search limit 127, no oracle
     - 16 of 20
     - 6 of 20
     - 22 of 40
   * - Held timing, phase-search limit 127, ``cal``
     - 18 of 20
     - 13 of 20
     - 31 of 40
   * - Held timing, phase-search limit 127, ``freq``
     - 16 of 20
     - 9 of 20
     - 25 of 40
   * - Held timing, phase-search limit 127, ``both``
     - 19 of 20
     - 13 of 20
     - 32 of 40
   * - Held timing, limit 127, short loop with the first stage adapting, no oracle
     - 14 of 20
     - 0 of 20
     - 14 of 40
   * - Held timing, limit 127, short loop with the first stage adapting, ``cal``
     - 20 of 20
     - 2 of 20
     - 22 of 40
   * - Held timing, limit 127, short loop with the first stage adapting, ``freq``
     - 14 of 20
     - 0 of 20
     - 14 of 40
   * - Held timing, limit 127, short loop with the first stage adapting, ``both``
     - 19 of 20
     - 4 of 20
     - 23 of 40
   * - The same, nearer candidate first, no oracle
     - 19 of 20
     - 0 of 20
     - 19 of 40
   * - The same, nearer candidate first, ``cal``
     - 20 of 20
     - 2 of 20
     - 22 of 40
   * - The same, nearer candidate first, ``freq``
     - 20 of 20
     - 1 of 20
     - 21 of 40
   * - The same, nearer candidate first, ``both``
     - 19 of 20
     - 4 of 20
     - 23 of 40

Every row ran ``make acquisition-twin ACQ_CASES=40 ACQ_JOBS=2`` with ``ACQ_ORACLE`` set to the row's
oracle (empty for none) and ``ACQ_TWIN_SETTINGS`` set to the configuration's object:

.. code-block:: none

   walk          '{"cal": 1}'
   held timing   '{"cal": 1, "timing_hold": 1, "timing_pull_blocks": 12}'
   limit 31      '{"cal": 1, "timing_hold": 1, "timing_pull_blocks": 12, "bps_limit": 31}'
   limit 127     '{"cal": 1, "timing_hold": 1, "timing_pull_blocks": 12, "bps_limit": 127}'
   short loop    '{"cal": 1, "timing_hold": 1, "timing_pull_blocks": 12, "bps_limit": 127, "blind_interval": 8, "blind_delay": 32, "foe_blocks": 4, "lock_limit": 12, "cma_limit": 220, "guard_updates": 110, "cma_shift": 0, "cma_steps": [[75, 1], [150, 2]], "mimo_shift": 1, "qam64": {"acq_taps": 7, "mimo_acq_taps": 5, "cma_limit": 300, "cma_steps": [[150, 1], [225, 2]], "foe_blocks": 3, "lock_limit": 8, "guard_updates": 150, "dd_shift": 5, "mimo_dd_shift": 6}}'
   nearer first  '{"cal": 1, "timing_hold": 1, "timing_pull_blocks": 12, "bps_limit": 127, "blind_interval": 8, "blind_delay": 32, "foe_blocks": 4, "lock_limit": 12, "cma_limit": 220, "guard_updates": 110, "cma_shift": 0, "cma_steps": [[75, 1], [150, 2]], "mimo_shift": 1, "qam64": {"acq_taps": 7, "mimo_acq_taps": 5, "cma_limit": 300, "cma_steps": [[150, 1], [225, 2]], "foe_blocks": 3, "lock_limit": 8, "guard_updates": 150, "dd_shift": 5, "mimo_dd_shift": 6}, "alias_zero": 0, "alias_eye": 0}'

For example, the last row ran

.. code-block:: none

   make acquisition-twin ACQ_CASES=40 ACQ_JOBS=2 ACQ_ORACLE=both ACQ_TWIN_SETTINGS='{"cal": 1, "timing_hold": 1, "timing_pull_blocks": 12, "bps_limit": 127, "blind_interval": 8, "blind_delay": 32, "foe_blocks": 4, "lock_limit": 12, "cma_limit": 220, "guard_updates": 110, "cma_shift": 0, "cma_steps": [[75, 1], [150, 2]], "mimo_shift": 1, "qam64": {"acq_taps": 7, "mimo_acq_taps": 5, "cma_limit": 300, "cma_steps": [[150, 1], [225, 2]], "foe_blocks": 3, "lock_limit": 8, "guard_updates": 150, "dd_shift": 5, "mimo_dd_shift": 6}, "alias_zero": 0, "alias_eye": 0}'

The held timing alone (the stage-0 defaults otherwise) locks 22 of the 40 draws against 24 with the
walk. It loses the 16-QAM draws 8, 28 and 36 and the 64-QAM draws 1, 7 and 29, and gains the 64-QAM
draws 11, 13, 15 and 39. On the three 16-QAM draws the held timing stays within 0.1 symbol of its
handover value, and it ends 0.07 to 0.42 symbol from where the walk ends, so the sampling phase
differs but does not move. The cause of the losses was not traced further. A single attempt of the
defaults still runs to about vector 37,500 before its lock timeout, far past the budget.

The phase-search limit of 31 costs 64-QAM most of its locks (0 of 20 against 6 without an oracle, 7
against 13 with the first stage at the channel's inverse), because 64-QAM points beyond the outer
levels then give the same distance at every test phase. The limit of 127 gives the same lock or miss
as the unlimited search in every draw of the four runs, so the twin's unlimited default stands for
the changed block.

The short loop with the budget's limits locks 14 of the 20 16-QAM draws, early, but resolves an
ambiguous skew read only where the first stage learns it, because zero is loaded for such a read and
an alias restart needs an open eye (``alias_eye`` 0.5). Loading the nearer candidate first and
moving the alias schedule on at every timeout (``alias_eye`` 0) brings 16-QAM to 19 of 20, the same
as the walk with the stage-0 defaults, with its locks from symbol 22,036 (median 28,276) against a
median of 81,548. The locks came in attempts 1 to 4, so the alias restarts resolved skews that the
first candidate missed. On draws 0 to 19 with an earlier step schedule, ``alias_eye`` 0.5 locked 6
of the 10 16-QAM draws and 0 locked 9, so every timeout moves the schedule on.

64-QAM locks no draw without an oracle and at most 4 of 20 with both. Its attempt does not open the
eye within the budget even with the first stage and the frequency word at the channel's values. Of
the 64-QAM settings tried on the odd draws 1 to 19 with both oracles, the longer blind stage with 7
butterfly and 5 MIMO taps (300 short updates) and decision-directed step shifts 5 and 6 did best (4
of 10, against 0 with the 16-QAM blind settings and 11 and 7 taps). Longer 64-QAM attempts beyond
the budget, with the other settings chosen below, locked 1 of the 20 64-QAM draws of 0 to 39 at
6,455 to 7,680 vectors per attempt (400 short blind updates, 6 frequency blocks, 16
decision-directed updates) and 4 at 11,000 vectors (800, 8 and 24), against 6 for the single attempt
of the defaults with held timing. The 64-QAM stages of these longer attempts were not searched
further.

The stage ends below are those of the configuration with the nearer candidate first on draws 0 to
39, and the runs on draws 0 to 399 gave the same figures. Stage 0 ended at vector 3,072 in every
draw, and no attempt took more than 5,400 vectors.

.. list-table:: Stage lengths in vectors with the chosen settings
   :header-rows: 1
   :widths: 40 30 30

   * - Stage
     - 16-QAM
     - 64-QAM
   * - Stage 0
     - 3,072
     - 3,072
   * - Imbalance step of an alias restart
     - 1,024
     - 1,024
   * - Blind (220 and 300 short updates)
     - 1,840 to 1,855
     - 2,480 to 2,495
   * - Frequency acquisition (4 and 3 blocks)
     - 1,312 to 1,368
     - 928 to 1,080
   * - Decision-directed up to the lock timeout (12 and 8 updates)
     - 1,144
     - 792
   * - First attempt
     - 4,311
     - 4,215
   * - Attempt after an alias restart
     - 5,376
     - 5,376

The first attempt and three alias restarts end by vector 23,511 (64-QAM 23,415), and a fifth attempt
starts but cannot reach its timeout. The frequency stage takes more than its blocks because a block
ends on a multiple of 256 vectors and the decision takes effect 96 vectors after the update that
makes it.

The chosen settings are those of the short loop with the nearer candidate first, given below as twin
settings and as block fields. They are the only configuration tried that fits the budget and locks
16-QAM as well as the present defaults, and they leave 64-QAM far short. The twin's ``DEFAULTS``
keep the present block's settings, with every new setting off.

.. code-block:: json

   {
     "cal": 1,
     "timing_hold": 1,
     "timing_pull_blocks": 12,
     "bps_limit": 127,
     "blind_interval": 8,
     "blind_delay": 32,
     "foe_blocks": 4,
     "lock_limit": 12,
     "cma_limit": 220,
     "guard_updates": 110,
     "cma_shift": 0,
     "cma_steps": [[75, 1], [150, 2]],
     "mimo_shift": 1,
     "qam64": {
       "acq_taps": 7,
       "mimo_acq_taps": 5,
       "cma_limit": 300,
       "cma_steps": [[150, 1], [225, 2]],
       "foe_blocks": 3,
       "lock_limit": 8,
       "guard_updates": 150,
       "dd_shift": 5,
       "mimo_dd_shift": 6
     },
     "alias_zero": 0,
     "alias_eye": 0
   }

.. list-table:: Block fields of the chosen settings (fields not listed as in the records)
   :header-rows: 1
   :widths: 40 18 18 24

   * - Field
     - 16-QAM
     - 64-QAM
     - Twin setting
   * - ``timing_pull_blocks``
     - 12
     - 12
     - ``timing_pull_blocks``
   * - ``cal_alias_zero``, ``cal_alias_eye``
     - 0, 0
     - 0, 0
     - ``alias_zero``, ``alias_eye``
   * - ``acq_blind_interval``, ``acq_blind_delay``
     - 8, 32
     - 8, 32
     - ``blind_interval``, ``blind_delay``
   * - ``adapt_cma_updates``, ``adapt_guard_updates``
     - 220, 110
     - 300, 150
     - ``cma_limit``, ``guard_updates``
   * - ``adapt_mu_cma_shift``, ``adapt_mu_mimo_shift``
     - 0, 1
     - 0, 1
     - ``cma_shift``, ``mimo_shift``
   * - ``adapt_cma_step1_updates``, ``adapt_mu_cma_step1_shift``
     - 75, 1
     - 150, 1
     - ``cma_steps``
   * - ``adapt_cma_step2_updates``, ``adapt_mu_cma_step2_shift``
     - 150, 2
     - 225, 2
     - ``cma_steps``
   * - ``acq_foe_blocks``, ``adapt_lock_updates``
     - 4, 12
     - 3, 8
     - ``foe_blocks``, ``lock_limit``
   * - ``acq_bfly_taps``, ``acq_mimo_taps``
     - 7, 5
     - 7, 5
     - ``acq_taps``, ``mimo_acq_taps``
   * - ``adapt_mu_dd_shift``, ``adapt_mu_mimo_dd_shift``
     - 7, 7
     - 5, 6
     - ``dd_shift``, ``mimo_dd_shift``

``twin_settings`` of ``vn_targets.py`` maps these fields back to the twin settings above, except for
the register resolution of ``alias_skew``, ``cal_tone_min`` and ``alias_margin``. The held timing
and the phase-search limit of 127 have no field. The present commit rule rejects a blind delay of 32
unless the first stage is held or frozen (REJ_ADAPT_INTERVAL), so these fields need the changed
engine.

.. list-table:: The chosen settings on 200 draws
   :header-rows: 1
   :widths: 34 16 34 16

   * - Figure
     - Target
     - Measured
     - Make target
   * - Draws 0 to 199 locked within 100,000 symbols in the twin
     - at least 196 of 200
     - 93 of 200 (16-QAM 91 of 100, 64-QAM 2 of 100), target missed. Locks from symbol 22,036
       (median 32,420), in attempts 1 to 4 (59, 24, 7 and 3 draws)
     - ``make acquisition-twin ACQ_CASES=200 ACQ_JOBS=2`` with the settings above in
       ``ACQ_TWIN_SETTINGS``
   * - Draws 200 to 399, on which no setting was tuned
     - at least 196 of 200
     - 92 of 200 (16-QAM 92 of 100, 64-QAM 0 of 100), target missed. The 16-QAM locks from
       symbol 22,036 (median 31,372), in attempts 1 to 4 (58, 20, 9 and 5 draws)
     - The same with ``ACQ_FIRST=200``

On draws 0 to 199 the stage-0 defaults lock 122 (16-QAM 93, 64-QAM 29, Results with stage 0), so the
chosen settings lose 27 64-QAM draws and 2 16-QAM draws against them. Of the 9 16-QAM misses, four
(74, 110, 176 and 198) locked both polarizations in the decision-directed stage and later lost the
lock of one, which the twin's controller does not answer with a restart once the attempt has locked.
Draw 176 lost the lock of Y at vector 24,985, 15 vectors before the record's end. The other five ran
through all five attempts. Draw 10, whose skews of -0.72 and +0.69 symbol need the fourth entry of
the alias schedule, reached it in its fourth attempt without a lock.

On draws 200 to 399 the stage-0 defaults lock 122 (16-QAM 87, 64-QAM 35), so the chosen settings
gain 5 16-QAM draws and lose all 35 64-QAM draws there. Three of the 8 16-QAM misses (264, 270 and
320) ended with an open eye (0.38) in the decision-directed stage of an attempt before the fifth, as
the draws that lost their lock above, which was not checked on these draws. Stage 0 ended at vector
3,072 in all 400 draws. Of the 930 attempts that ended in a restart none took more than 5,376
vectors, and of the 227 last attempts that reached the decision-directed stage none would have run
past 5,384 vectors to its timeout.

The 200-draw runs took 757 seconds (draws 0 to 199, the resampler output of draws 40 to 199 computed
afresh) and 779 seconds (draws 200 to 399, all afresh) with ``ACQ_JOBS=2``. With the resampler
output cached a draw takes about 3 seconds per job at the defaults and 5 to 7 with the short loop,
and computing the held timing's output adds about 4.5.

Symbol count of the model's timing loop
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

``make count-study`` runs records through the model's ingest, resampler and timing loop alone,
each once with HOLD clear at five values of TARGET (0x0000, 0x1000, 0x8000, 0xF000 and 0xFFFF)
and once with HOLD set, and counts the records whose symbol count lies within one of the samples
divided by the channel's true ratio. The loop is closed from vector 0 with ``timing_kp_shift`` 11,
``timing_ki_shift`` 19, the largest clamp, the derived walk and the pull-in at its reset values,
at 2 samples per symbol with 8-bit samples. The records come in four classes in turn. The line
class joins QPSK or 16-QAM symbols by straight lines without noise, at -220 to +220 ppm over
20,000 to 40,000 symbols, and cuts each record so that samples divided by the true ratio lie
within 0.003 of a whole number on the side where a final sampling point outside 0 to 1 symbol
breaks the count. The other three draw a clock offset of -230 to +230 ppm, 100 to 40,000 symbols,
QPSK, 16-QAM or 64-QAM, a raised-cosine or root-raised-cosine pulse of roll-off 0.1 to 0.5 and a
start within half a symbol of a symbol instant. They are clean, or have an SNR of 10 to 24 dB, or
add to that noise a random polarization rotation at both ends, up to 0.3 symbol of DGD and up to
0.3 symbol of skew on every tributary. The study also reads the final sampling point phi from the
positions of the last output, and reports phi less the effective target t / 2**16 on records
whose walk ended at least 2,048 vectors before their end (settled), and the pull-in rate against
the true offset. ``COUNT_BEFORE`` runs the resampler model of another revision beside the present
one on the same records.

.. list-table:: Records 0 to 1,199, HOLD clear, ``make count-study ACQ_JOBS=3 COUNT_BEFORE=8507cca``
   :header-rows: 1
   :widths: 16 12 12 12 12 12 24

   * - Class
     - 0x0000
     - 0x1000
     - 0x8000
     - 0xF000
     - 0xFFFF
     - Largest settled phi - t
   * - Line, of 150
     - 150 (124)
     - 150 (136)
     - 150 (150)
     - 150 (142)
     - 150 (127)
     - 0.172
   * - Clean, of 300
     - 300 (298)
     - 300 (300)
     - 300 (300)
     - 300 (300)
     - 300 (300)
     - 0.086
   * - Noisy, of 300
     - 300 (297)
     - 300 (300)
     - 300 (300)
     - 300 (300)
     - 300 (300)
     - 0.182
   * - Impaired, of 300
     - 300 (298)
     - 300 (300)
     - 300 (300)
     - 300 (300)
     - 300 (300)
     - 0.120

Each cell gives the records within one on the present model and, in parentheses, on revision
8507cca, before the limits on TARGET and the wait of the walk. On the present model no run ends
with phi outside 0 to 1 symbol, against 24 to 45 runs per class at 0x0000 and 0xFFFF on 8507cca.
With HOLD set both revisions keep the count on all 1,200 records, and phi ends up to 0.403 symbol
from half a symbol. The run took 16 minutes.

On settled records phi lies within 0.03 to 0.04 symbol rms of the target in the clean, noisy and
impaired classes and within 0.08 in the line class, and it never strays further than 0.182 from
the walked target once tracking has begun. At 0 ppm without noise the detector's phase follows
a delay of the channel to within 0.004 symbol for raised-cosine and root-raised-cosine pulses and
0.036 for symbols joined by straight lines, which are not band-limited at 2 samples per symbol,
and a delay of the interpolator to within 0.023 to 0.036 symbol for every pulse. On line records
from 60 to 240 ppm phi swings about the target by 0.08 to 0.09 symbol rms and up to 0.17, which
the interpolator's error, swept by the offset, would explain (not shown). The reference carries the rate's error over the sub-blocks' distance from vector
0, which on 8507cca put the end of the walk 0.02 to 0.04 symbol outward at 140 to 230 ppm and up
to 0.09 symbol on line records. A reference from sub-block 0 alone removed that part, but it
slipped a whole symbol on acquisition draws 151 and 173 in the model and the twin, because one
sub-block of those draws is a poor estimate of the tone matrix, and it was not kept.

The pull-in rate r reads within 60 ppm of the offset on clean records, with a mean of about
+20 ppm below -140 ppm and -20 ppm above +140 ppm, within 95 ppm on line records (25 to 30%
above the offset on average below 60 ppm, -65 to +89% on single records), and within 163 and 140
ppm on noisy and impaired records. The provisional rate r_a misses by up to 350 ppm on noisy
records, beyond the 113 ppm that Range allows. A pass over the study's output outside the tree,
on the same records with the sub-block-0 reference and on 8507cca, found 3 noisy raised-cosine
records at 10 to 14 dB whose phi sat outside 0 to 1 symbol just after the handover, where a
record ending there would miss the count.

Timing pull-in study in the twin
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The timing loop of the block breaks the count invariant while it pulls in a clock offset. The
feed-forward pull-in of the plan is modelled first in ``dv/model/vn_twin_timing.py``, in double
precision but with the block's vector structure (8 output samples per tributary and vector, the
NCO and its clamp, corrections from vector n applied at vector n + 32). It has the interface of
the twin's closed loop, and the acquisition study above runs on its output. The specification,
the model and the RTL have since taken it up.

The timing tones are formed per tributary, so that no I-Q skew can null them. Each tributary is
passed through a band-edge filter, B = (x(j) - x(j-2)) + i(x(j-1) - x(j-3)), and the ten products
of the 4x4 Hermitian tone matrix are summed per vector with alternating sign. A variant with only
the four diagonal tones slipped by 19 and 21 symbols on two records with 0.5 symbol of DGD and a
45-degree output rotation, so the whole matrix is used, weighted as its Frobenius norm.

.. list-table:: Pull-in settings of the twin
   :header-rows: 1
   :widths: 40 60

   * - Setting
     - Value
   * - Rate measure
     - 12 sub-blocks of 64 vectors from the record start (the draws' reset value). A provisional
       rate from sub-blocks 2 and 0 corrects the step from vector v_p = 256 on, and a residual
       rate from the products 4 sub-blocks apart after v_p completes it.
   * - Integrator load
     - at the handover h = 831 with the step that the total rate gives, acting from vector 863
   * - Reference
     - the sub-block sums turned back by the piecewise phase of the two rates, so that the tone
       phase is referred to vector 0
   * - Tracking
     - wrapped phase error between the tone matrix smoothed at 1/64 and the reference, against a
       target that walks from the handover phase to TARGET less half a turn at 2**-14 turn per
       vector. With ``timing_hold`` 1 the target stays at the handover phase, or walks back to
       three eighths of a turn from beyond it
   * - Stated range
     - 7/8 of the clamp divided by the step: 213 ppm at 2 samples per symbol, +342 ppm at 1.25 and
       -53 ppm at 8 with the largest clamp

The record starts half a symbol in, and the walk ends half a symbol after input sample 0. The
symbols out of a record equal ceil(samples / ratio - 1/2 - d), where d is the net change of
timing over the record in symbols, so the count error lies in [-1/2 - d, 1/2 - d), and only a net
change between -1/2 and 1/2 keeps it within one.

.. list-table::
   :header-rows: 1
   :widths: 40 14 30 16

   * - Figure
     - Target
     - Measured
     - Make target
   * - Acquisition draws whose symbol count is within one of samples / ratio, without a slip
     - 200 of 200
     - 200 of 200, worst count error 0.597 (case 183). With the closed loop of ``vn_twin.py`` on
       the same front end, 79 of 200 miss.
     - ``make timing-twin ACQ_CASES=200 ACQ_JOBS=2``
   * - Residual timing jitter over the last quarter of a record
     -
     - worst 0.057 symbol rms (case 80), 0.029 symbol rms over all draws
     - ``make timing-twin ACQ_CASES=200 ACQ_JOBS=2``
   * - Error of the measured rate
     -
     - 58.0 ppm rms, 457 ppm at most
     - ``make timing-twin ACQ_CASES=200 ACQ_JOBS=2``

These figures were measured again with TARGET limited to 0x4000 to 0xC000 and the walk waiting
while the loop lags it by an eighth of a turn, and every case line came out unchanged. The draws
use TARGET 0x8000, so the limits do not act. The walk waits on 23 of the 200 draws and ends up to
316 vectors later there, which leaves the last quarter of every record unchanged. With the
reference from sub-block 0 alone, tried and dropped, 198 of 200 kept the count (draws 151 and 173
slipped a whole symbol), the worst count error was 1.227, and the jitter rose to 0.102 symbol rms
at worst and 0.044 over all draws.

``test_twin_timing.py`` in ``make test-model`` runs three directed records that the closed loop
of ``vn_twin.py`` misses by 14.1, -9.6 and 12.5 symbols (+210 ppm with half a symbol of I-Q skew on
X, -210 ppm with 0.5 symbol of DGD and a polarization rotation, 1.25 samples per symbol at +340
ppm), each with the walk and with the target held. It asserts a count within one, a final
timing within 0.2 symbol of the target with the walk and within half a symbol of the start when
held, and a residual jitter under 0.05 symbol. The weakest tone was swept by the roll-off at +210
ppm on two seeds only. With the rate taken over the whole pull-in, pull-in held down to a
per-vector tone SNR of -22.8 dB and failed at -24.2 dB on one seed, against -15.8 to -20.9 dB over
the acquisition draws. The present pull-in has not been swept, so a guaranteed figure is not
stated yet. A commit that closes the loop in mid-record is not modelled.

Closed loops against the twin
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``test_loops.TwinTest`` runs five records of 8,192 symbols with center taps through the model and
the twin, with the timing loop tracking a clock offset or the frequency unit in its coarse mode
from a start word at the offset, and requires the model to lie within 0.3 dB of the twin. It is an
expected failure. The figures of this section were measured before the resampler's output widened
to 13 bits. Note that ``vn_twin.output_snr`` leaves out ``skip`` symbols at both ends of the
record, so with a skip of 4,000 the test measures symbols 4,000 to 4,191 only.

.. list-table:: Output SNR of ``TwinTest``, X / Y, in dB, symbols 4,000 to 4,191
   :header-rows: 1
   :widths: 52 24 24

   * - Record
     - Model
     - Twin
   * - QPSK, 14 dB, +100 ppm
     - 9.52 / 9.40
     - 10.21 / 10.02
   * - 16-QAM, 18 dB, -100 ppm
     - 9.12 / 0.16
     - 11.13 / 11.04
   * - QPSK, 14 dB, coarse frequency estimate
     - 11.31 / 11.26
     - 11.35 / 11.30
   * - 16-QAM, 18 dB, coarse frequency estimate
     - 15.07 / 15.51
     - 15.04 / 15.51
   * - 64-QAM, 24 dB, coarse frequency estimate
     - -23.98 / -12.95
     - -14.19 / -14.35

With the 13-bit resampler output the model gives 9.58 / 9.44 dB on the QPSK record at +100 ppm and
9.35 / 8.66 dB on the 16-QAM record at -100 ppm, and the same figures as above on the three
coarse-mode records. The findings that ``test_twin_loops.py`` asserts still hold.

The table comes from ``PYTHONPATH=dv/model python3 -m unittest -v test_loops.TwinTest``. The
three failing records have three different causes, and none of them is a loss in the model's
arithmetic. ``test_twin_loops.py`` splits the chain and asserts each finding below. It runs in
``make test-model``, and each class can be run alone with ``PYTHONPATH=dv/model python3 -m
unittest -v test_twin_loops.NAME``.

The QPSK record at +100 ppm measures a difference of sampling phase. The specification hands over
at vector P + 63 (575), while the twin hands over at the end of the pull-in (vector 511), so in the
model the timing drifts for 64 more vectors, 0.026 symbol at this offset, before the target takes
it. The target then walks toward ``timing_target`` at 2**-15 turn per vector, which is half a symbol
from the record start, so the difference lasts the whole record. At symbol 4,096 the model samples
0.165 symbol early and the twin 0.147 symbol early. With center taps the output SNR falls steeply
with the sampling phase there, so these 0.018 symbol cost 0.3 to 0.7 dB. A copy of the twin's loop
with the pull-in of the specification (handover at P + 63 with the target held for 16 vectors, each
vector measured on the smoother before it, sub-blocks weighed alike) follows the model's timing
within 0.002 symbol over the record and its output SNR within 0.06 dB. Of the three deviations only
the handover moves the twin's figure by more than 0.1 dB.

.. list-table:: QPSK at 14 dB and +100 ppm, X / Y, in dB (``TimingGapTest``)
   :header-rows: 1
   :widths: 52 24 24

   * - Chain
     - Symbols 4,000 to 4,191
     - Symbols 4,000 to 8,127
   * - Model
     - 9.52 / 9.40
     - 9.05 / 9.06
   * - Twin
     - 10.21 / 10.02
     - 9.37 / 9.37
   * - Twin with the pull-in of the specification
     - 9.58 / 9.43
     - 9.07 / 9.09
   * - Twin with the handover at P + 63 only
     -
     - 9.02 / 9.04
   * - Twin with the measure on the smoother before only
     -
     - 9.36 / 9.36
   * - Twin with the sub-blocks weighed alike only
     -
     - 9.38 / 9.37
   * - The model's resampler output through the twin's chain
     - 9.53 / 9.38
     - 9.06 / 9.07
   * - Model with the twin's rate and reference loaded at the end of the pull-in
     -
     - 9.02 / 9.03

The model's rate is -3.657e-4 turn per vector against -3.706e-4 for the twin, and the true rate is
-4.0e-4. Loading the twin's rate and reference leaves the model's figure where it was, so the
pull-in result is not the cause.

In the 16-QAM record at -100 ppm both chains lose the carrier. From the handover on the timing lies
0.15 to 0.33 symbol late and walks on toward half a symbol, where the center-tap eye of 16-QAM at
18 dB closes. In the model and in the twin the output SNR of blocks of 512 symbols falls below 10
dB from symbol 1,536 on, and the phase search slips. Over symbols 4,000 to 8,127 the model gives
-13.13 / -12.17 dB and the twin -15.42 / -0.23 dB. The 192 symbols of the test fall where the
twin's slips had left a constant rotation of two quarter turns on X and one on Y, which the
complex gain of the measure absorbs (``TimingGapTest``).

In the 64-QAM record the model's frequency word and the twin's agree within 2.1e-5 turn per symbol
at every vector, but the coarse estimate itself misses the offset of 0.03125 turn per symbol. Its
first word (vector 303) is 0.02111 and its last 0.02848, and neither phase search holds the carrier
at that residual. Over symbols 4,000 to 8,127 the model gives -18.58 / -30.66 dB and the twin
-11.13 / -11.30 dB. With the offset as a fixed word (``foe_mode`` 0) the model gives 20.89 / 20.77
dB and the twin 20.90 / 20.76 dB (``FrequencyGapTest``). The coarse-mode records of QPSK and 16-QAM
pass.

With the target at the sampling phase of the record start, which is the symbol instant of these
channels, the same two timing records show no gap. Records of 16,384 symbols with
``timing_target`` 0 and ``timing_ramp_shift`` 12, measured over symbols 8,000 to 16,319, after the
walk has ended:

.. list-table:: Target at the start phase, X / Y, in dB (``TimingGapTest``)
   :header-rows: 1
   :widths: 34 22 22 22

   * - Record
     - Model
     - Twin
     - Twin with the pull-in of the specification
   * - QPSK, 14 dB, +100 ppm
     - 11.54 / 11.59
     - 11.58 / 11.63
     - 11.56 / 11.61
   * - 16-QAM, 18 dB, -100 ppm
     - 15.36 / 15.44
     - 15.42 / 15.50
     - 15.37 / 15.45

``TwinTest`` itself is unchanged and stays an expected failure.

Fixed-point noise budget
------------------------

The noise budget compares each unit of the chain with the same unit computed on real numbers from
the same input, in the steady state, so that acquisition plays no part, and checks every unit
against its share of the 0.3 dB accuracy target (interface specification, Fixed-point accuracy).
``make noise-budget`` (``dv/model/noise_budget.py``) runs the channels of the two accuracy records
over 40,000 symbols each, in an accuracy run and a front-end run. The accuracy run makes three
changes to the records. The sample clock is at -20 ppm and the resampler steps at that exact ratio
with the timing loop open, because a ratio word above one would select an anti-alias filter that the
accuracy records do not use. The first stage holds the exact inverse of the channel's I-Q skew and
imbalance, and the butterfly a least-squares fit against the transmitted symbols on 20,000 symbols
of the same channel without phase noise, both rounded to the host's 16 bits. The frequency word
holds the channel's offset, and adaptation is frozen except where stated. The front-end run takes
the same channels at 4 samples per symbol, so that the ratio just below 2 selects anti-alias set 4,
and turns both ingest loops on (DC and gain shifts of 10, one shared gain preset to 1.0, the
record's own mean sample magnitude as the gain target). Its taps are fitted on its own channel in
the same way, and it shares the clock offset and the frequency word of the accuracy run.

The SNR of a unit is the power of its unrounded output over the power of the difference between the
block's output and the unrounded one, the unit being fed the block's own input. The loss of a unit
is the drop in output SNR when the chain is computed in fixed point up to and including the unit,
and on real numbers after it, against the same chain one unit earlier. The loss of the adaptation
arithmetic is the drop from the engine with unrounded errors, gradients, increments and registers to
the block's engine (the adaptation rows below). The output SNR is that of Accuracy (one complex gain
fitted against the transmitted symbols), measured over the symbols from 2,048 to 128 before the end.
The unrounded units are those of the twin (``vn_twin.py``), and ``test_noise_budget.py`` checks that
its two filters equal the model's less their output rounding, that a unit beyond its share, a chain
beyond the target or a missing figure fails the budget, and that the front-end run reaches both
ingest loops and an anti-alias set other than 0. The script exits with status 1 when a unit exceeds
its share in either polarization or the sum of the units exceeds 0.3 dB, in either run. In the
accuracy run the chain of the twin reaches 17.03 / 17.05 dB (X / Y) on 16-QAM at 18 dB and 21.01 /
20.99 dB on 64-QAM at 24 dB with these taps. Both runs of both records take about two minutes.

.. list-table:: Noise budget per unit, accuracy run, ``make noise-budget``
   :header-rows: 1
   :widths: 22 14 14 10 20 20

   * - Unit
     - SNR at its output, 16-QAM
     - SNR at its output, 64-QAM
     - Share
     - Loss (X / Y), 16-QAM
     - Loss (X / Y), 64-QAM
   * - ADC of the channel, 8 bits
     - 21.8 dB
     - 22.1 dB
     - none
     - none against the twin, which sees the same samples
     - none against the twin
   * - Ingest DC and gain
     - exact (loops off in these records)
     - exact
     - 0.02 dB
     - 0 / 0
     - 0 / 0
   * - Anti-alias filter
     - exact (coefficient set 0 at a ratio of one or below)
     - exact
     - 0.02 dB
     - 0 / 0
     - 0 / 0
   * - Resampler
     - 69.9 dB
     - 69.9 dB
     - 0.03 dB
     - 0.000 / -0.001 dB
     - 0.000 / 0.000 dB
   * - MIMO filter
     - 78.5 dB
     - 78.4 dB
     - 0.02 dB
     - 0.000 / 0.000 dB
     - 0.000 / 0.000 dB
   * - Butterfly
     - 76.8 dB
     - 77.0 dB
     - 0.02 dB
     - 0.000 / 0.000 dB
     - 0.000 / 0.000 dB
   * - Frequency removal
     - 77.4 dB
     - 77.4 dB
     - 0.02 dB
     - 0.000 / 0.000 dB
     - 0.000 / 0.000 dB
   * - Phase search
     - 40.4 dB
     - 43.7 dB
     - 0.07 dB
     - -0.001 / 0.003 dB
     - 0.002 / 0.002 dB
   * - Decision
     - exact (no decision of 80,000 differs)
     - exact
     - none
     - 0
     - 0
   * - Adaptation, decision error
     - 59.8 dB
     - 55.3 dB
     - 0.05 dB, with the engine
     - -0.001 / 0.001 dB, the engine's loss
     - 0.004 / 0.001 dB, the engine's loss
   * - Adaptation, CMA error
     - 70.8 dB
     - 72.0 dB
     - with the engine
     - not used in the steady state
     - not used in the steady state
   * - Whole chain, the sum of the units
     -
     -
     - 0.3 dB
     - -0.002 / 0.004 dB
     - 0.005 / 0.002 dB

In the accuracy run every unit lies within its share on both records. The negative losses of
a few thousandths of a dB show the spread of the measurement on 40,000 symbols. The channel
generator sets the level that the first stage expects, which drives the 8-bit ADC into clipping on
4.4 % (16-QAM) and 4.2 % (64-QAM) of the samples. The clipped samples sit at the rails of the 12-bit
ingest range and the cubic interpolator overshoots between them. The 13-bit output of the resampler
(Resampler and timing, Interpolator) keeps the overshoot, as the twin does. With the 12-bit
saturated output of the earlier tree the resampler's SNR was 37.2 / 37.3 dB and its loss 0.131 /
0.137 dB on 16-QAM and 0.350 / 0.356 dB on 64-QAM, beyond the target. The phase search's lower SNR
comes from test phases that differ from the twin's choice, which costs nothing at the output in the
steady state.

The ingest loops are off and the anti-alias filter passes the samples unchanged in the accuracy
run, so its rows check only that both are exact there. The front-end run measures them.

.. list-table:: Noise budget per unit, front-end run, ``make noise-budget``
   :header-rows: 1
   :widths: 22 14 14 10 20 20

   * - Unit
     - SNR at its output, 16-QAM
     - SNR at its output, 64-QAM
     - Share
     - Loss (X / Y), 16-QAM
     - Loss (X / Y), 64-QAM
   * - ADC of the channel, 8 bits
     - 21.1 dB (4.9 % clipped)
     - 21.8 dB (4.3 % clipped)
     - none
     - none against the twin
     - none against the twin
   * - Ingest DC and gain
     - 55.4 dB
     - 56.3 dB
     - 0.02 dB
     - 0.008 / 0.010 dB
     - 0.020 / 0.018 dB, X beyond its share
   * - Anti-alias filter, set 4
     - 70.5 dB
     - 70.5 dB
     - 0.02 dB
     - 0.000 / 0.000 dB
     - 0.000 / 0.000 dB
   * - Resampler
     - 70.3 dB
     - 70.3 dB
     - 0.03 dB
     - -0.001 / 0.000 dB
     - 0.000 / 0.000 dB
   * - MIMO filter
     - 78.3 dB
     - 78.3 dB
     - 0.02 dB
     - 0.000 / 0.000 dB
     - 0.000 / 0.000 dB
   * - Butterfly
     - 72.9 dB
     - 76.7 dB
     - 0.02 dB
     - 0.000 / 0.000 dB
     - -0.001 / 0.000 dB
   * - Frequency removal
     - 77.4 dB
     - 77.4 dB
     - 0.02 dB
     - 0.000 / 0.000 dB
     - 0.000 / 0.000 dB
   * - Phase search
     - 40.6 dB
     - 43.9 dB
     - 0.07 dB
     - -0.001 / 0.002 dB
     - 0.005 / 0.002 dB
   * - Adaptation arithmetic
     - 60.0 dB (decision error)
     - 55.0 dB (decision error)
     - 0.05 dB
     - -0.001 / -0.002 dB
     - 0.002 / -0.001 dB
   * - Whole chain, the sum of the units
     -
     -
     - 0.3 dB
     - 0.005 / 0.010 dB
     - 0.028 / 0.019 dB

The twin reaches 17.11 / 17.12 dB on 16-QAM and 21.27 / 21.27 dB on 64-QAM in the front-end run.
The ingest loops miss their share on 64-QAM by 0.0002 dB (0.0202 dB in X), so ``make
noise-budget`` fails. The loss comes from the saturation of the gain stage at 12 bits, which
clips the rail samples whenever the gain lies above one. A check of the same records outside the
make target found 1.4 % to 1.7 % of the gain stage's unrounded outputs outside the 12-bit range,
and an SNR of 65 to 66 dB over the outputs within the range. The anti-alias filter's 13-bit output
keeps its overshoot between the clipped ADC samples (as far as 2,431 on these records, 1.4 % to
1.5 % of its outputs beyond the 12-bit range), and no output of the resampler reaches its 13-bit
limit. With the 12-bit saturated filter output of the earlier tree the filter lost 0.100 / 0.100
dB on 16-QAM and 0.272 / 0.270 dB on 64-QAM (SNR 38.8 and 39.0 dB).

The adaptation rows run decision-directed adaptation (forced mode, guard off, the MIMO step shift
of the decision-directed stage) from the same taps, and measure the output SNR over the second
half of the record.

.. list-table::
   :header-rows: 1
   :widths: 28 16 40 16

   * - Figure
     - Target
     - Measured
     - Make target
   * - Loss of the block against the twin in the steady state, accuracy run, 16-QAM at 18 dB
     - at most 0.3 dB, and each unit within its share
     - -0.002 / 0.004 dB (X / Y), every unit within its share
     - ``make noise-budget``
   * - The same, 64-QAM at 24 dB
     - at most 0.3 dB, and each unit within its share
     - 0.005 / 0.002 dB, every unit within its share
     - ``make noise-budget``
   * - The same in the front-end run (4 samples per symbol, ingest loops on), 16-QAM and 64-QAM
     - at most 0.3 dB, and each unit within its share
     - 0.005 / 0.010 dB and 0.028 / 0.019 dB. Not met, because the ingest loops lose 0.0202 dB in X
       on 64-QAM against their 0.02 dB, from the gain stage's 12-bit saturation. The make target
       fails
     - ``make noise-budget``
   * - Output SNR after decision-directed adaptation from the same taps, block arithmetic,
       engine unrounded (registers, gradients and increments) and unrounded decision errors too
     -
     - 17.014 / 17.085, 17.013 / 17.085 and 17.012 / 17.086 dB on 16-QAM, 21.023 / 21.009,
       21.023 / 21.010 and 21.027 / 21.010 dB on 64-QAM
     - ``make noise-budget``

Acquisition against the twin
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

On the 64-QAM draws 1 to 99 (the odd ones) the twin locks 14 of 50 (``make acquisition-twin
ACQ_CASES=100 ACQ_TWIN_SETTINGS='{"cal": 1}'``): draws 1, 7, 19, 21, 29, 41, 43, 53, 55, 57, 71,
75, 85 and 97, every one between symbol 91,124 and 99,944. The block locks draw 71 only (``make
acquisition ACQ_CASES=200``). The decision-directed stage of 64-QAM starts near symbol 91,500 in
the twin and 93,700 in the block, so every 64-QAM lock of either comes within the last 9,000
symbols of the record, and a small delay or a slightly worse eye turns it into a miss. The draws
below were run in the model, which is bit-exact with the block, and in the twin, on the earlier
tree whose resampler output saturated at 12 bits. They have not been run again with the 13-bit
output, and the rows that name a 13-bit resampler output used a copy of that tree's model. Each
hypothesis was tested with one change in a copy of the model or the twin outside the tree, which
no make target runs.

.. list-table:: Hypotheses tested on the 64-QAM draws that the twin locks and the block misses
   :header-rows: 1
   :widths: 46 40 14

   * - Change
     - Outcome
     - Held
   * - Phase search distances of the block in the twin, each error part limited to 31 as in
       Frequency derotation and phase search, Distances
     - the twin locks 2 of its 14 (29, 71), and every final frequency word lies below the
       channel's offset (by 2e-5 to 9.6e-4 of the symbol rate). Distances quantized to 1/32 of the
       level unit without the limit lock all of draws 7, 19, 41, 43 and 55, with the limit none
       of them, and a tie-break by the unquantized distance changes nothing
     - yes
   * - The limit removed, or raised to 127, in the model
     - draws 7, 19, 41 and 43 lock (97,784, 99,896, 97,268, 92,256 without the limit), 55 does
       not
     - yes
   * - Block's stage schedule in the twin (end of stage 0 moved from vector 3,072 to the block's
       3,351, which moves every later stage to the block's vector)
     - the twin locks 10 of its 14 (1, 21, 29 and 97 lost)
     - in part
   * - The same with the twin's resampler output clipped to 12 bits
     - 9 of 14 (1, 21, 55, 75 and 97 lost)
     - in part
   * - Resampler output of 13 bits in the model
     - draw 7 locks (98,544), the other 12 miss
     - in part
   * - The model's own front end (ingest, closed timing loop, 12-bit resampler) into the twin
     - draw 41 locks at the same symbol as with the twin's front end (92,232)
     - no
   * - The model's first-stage load of stage 0 into the twin (cross factors 0.065 / 0.108, gains
       0.892 / 0.998, against 0.051 / 0.113 and 0.942 / 0.990)
     - draw 41 locks at 92,232
     - no
   * - Adaptation engine without rounding in the model (registers as real numbers, errors,
       gradients and increments unrounded, multipliers of 16 bits)
     - draw 41 misses with the same stage vectors, so no update that rounds to zero holds the
       block back
     - no
   * - Coarse frequency estimator of the twin on the block's own butterfly output (draw 41)
     - 0.04669 against the block's 0.04659 of the symbol rate, both 1.7e-3 to 1.8e-3 below the
       channel's offset. At the start of the decision-directed stage the coarse error lay
       between -6.0e-3 and +3.3e-3 in the block (draws 19, 41, 43, 53, 55) and between -5.0e-3
       and +3.5e-3 in the twin on the block's schedule (7, 19, 41, 43, 53, 55, 57, 75, 85)
     - no
   * - Coarse word at the channel's offset in the model
     - draws 41 and 55 miss, the word drifting 4.7e-4 and 1.9e-4 below the offset in the
       decision-directed stage. With the 13-bit resampler as well, 55 locks at 99,992
     - no

The block's stage 0 ends at vector 3,351 against 3,072 in the twin. The 279 vectors are 31 for
each of its nine first-stage loads, which come at vectors 2,079 to 3,351, 159 apart, where the
twin's imbalance blocks are 128 vectors long. Its decision-directed stage therefore starts at
vector 23,415 against 22,887 (2,112 symbols later). This is a matter of latency and not of
arithmetic.

The distance limit of the phase search is what loses most of the 64-QAM draws. With the block's
distances the fine frequency tracking settles below the channel's offset, and without the limit
it follows the twin's. Why the limit biases the tracking was not analysed. The budget does not
show it, because the limit costs nothing once the eye is open. On that tree the stage schedule
and the resampler's saturation accounted for a few more draws each.

.. list-table:: 64-QAM draws 1 to 99 (50 draws) locked within 100,000 symbols
   :header-rows: 1
   :widths: 50 20 30

   * - Chain
     - Locked
     - Draws
   * - Block (the model), ``make acquisition ACQ_CASES=200``
     - 1 of 50
     - 71
   * - Twin, ``make acquisition-twin ACQ_CASES=100 ACQ_TWIN_SETTINGS='{"cal": 1}'``
     - 14 of 50
     - 1, 7, 19, 21, 29, 41, 43, 53, 55, 57, 71, 75, 85, 97
   * - Model without the distance limit (copy outside the tree)
     - 13 of 50
     - 7, 11, 19, 25, 29, 41, 43, 57, 61, 63, 71, 75, 95
   * - Model without the distance limit and with a 13-bit resampler output (copy outside the
       tree)
     - 17 of 50
     - 7, 11, 19, 25, 29, 39, 41, 43, 53, 55, 57, 61, 63, 71, 75, 89, 95

Without the limit the model locks 8 of the twin's 14 and 5 that the twin misses. With the 13-bit
resampler output as well it locks 10 of the twin's 14, and draws 41 and 55 at the symbols where
the twin locks them on the block's schedule (95,128 and 97,412). Three of the four it still misses
(1, 21 and 97, the fourth being 85) are draws that the block's schedule costs the twin. Every one
of these locks still comes after symbol 92,000, so the 64-QAM draws remain at the edge of the
record, and the target stays out of reach at these settings.

Running
-------

``make test-verilator`` builds both tops under Verilator and runs every test, and ``make
test-sim`` runs them under the simulator. ``make test-NAME-BUILD`` runs one test under Verilator
(for example ``make test-soft_reset-stream``) and ``make test-sim-NAME-BUILD`` under the
simulator. ``make throughput`` runs both throughput tests and ``ratio_long``, which are kept out of ``make test-verilator``
because they take several minutes. CI runs them beside the other tests under one make call. ``SEED`` sets the seed of the testbench and of the random initial state.
Each run leaves its case, logs and results in ``build/tb/verilator/NAME-BUILD`` or
``build/tb/sim/NAME-BUILD``.

A test whose behaviour the design does not meet yet stays in the list and is named, with a reason,
in ``dv/tests/known_failures.txt``. It is then reported but does not fail the run. A listed test
that passes is reported so that its line can be removed.

Coverage
--------

The Verilator models of ``make test`` are built with line, branch and cover-property coverage, and
each top-level test writes its data to ``coverage.dat`` in its own folder. ``make coverage`` runs
those tests first if they have not run, merges the lines and branches of the listed tests with
``verilator_coverage`` (cover properties left out) and counts the lines and branches of every
file under ``rtl/`` (``dv/tb/coverage.py``). The cover points are counted apart (see Cover
points). A listed test that passed but left no data fails the target. The target is 90% of the
lines and 90% of the branches. Lines listed in ``dv/coverage_exclusions.txt`` count neither
way, and each needs a reason there (none is listed). A test that fails under coverage fails the
run, and so does a missed target, unless ``coverage`` is listed as a known failure. Files with no
statement of their own (packages and the top levels, which only connect units) have no lines to
count. The per-file figures are written to ``build/cov/report.txt``.

Mutants
-------

The mutant table ``dv/mutants/table.tsv`` holds one-line faults drawn from the RTL, one a row,
each with the check that decides it. ``dv/mutants/run.py`` copies the tree, applies one row,
checks with slang that both builds still elaborate, and runs the row's check on the copy. It first
runs every test it will use on an unchanged copy, and stops if one fails there. Rows run
in parallel, four at a time under ``make mutants`` (``MUTANT_JOBS``), and are reported in the
table's order. Top-level tests
run under the simulator, because a Verilator build of every copy would take minutes, and
``--verilator`` runs them under Verilator instead. A row ends in one of the following ways.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Outcome
     - Meaning
   * - killed
     - The row's test fails on the mutated copy.
   * - equivalent
     - The test column is ``equiv-reset`` or ``equiv-settled``. The unit of the mutated copy is
       synthesized and proved equal to the same unit of the unchanged tree by the equivalence
       checker (``tools/equiv.mk``), from a hardware reset on (``reset``) or from the fourth
       clock after power-up for a unit without reset (``settled``). The RAM wrappers and the
       other modules of the unit's folder are black boxes, compared at their pins. A proof that
       ends without an answer counts as open.
   * - waived
     - The test column is ``waived``, and ``dv/mutants/waivers.tsv`` gives the reason. At most
       two rows of the table may be waived.

Faults reported from outside the draw are rows of ``dv/mutants/reported.tsv``, in the same
columns, with ids from R01, the class ``reported`` and the test written for each. ``run.py`` and
``make mutants`` run them with the drawn rows.

A copy that does not elaborate, a test that passes on the mutant and a time-out leave the row
open. ``make mutants`` runs the rows of the units in ``dv/mutants/ci_units.txt``. A unit is
listed there once every row of it is killed, proved equivalent or waived, and its rows then use
its fastest killing test.

.. list-table::
   :header-rows: 1
   :widths: 7 16 43 20 14

   * - Row
     - Unit
     - Fault
     - Check
     - Outcome
   * - M01
     - ``vn_seq``
     - Soft-reset guard inverted
     - ``test-commit_srst-mem``
     - killed
   * - M02
     - ``vn_wdma``
     - W queue popped on any last beat
     - ``test-soft_reset-mem``
     - killed
   * - M03
     - ``vn_axil_slave``
     - AW handshake taken on AWVALID or AWREADY
     - ``test-reg_access-mem``
     - killed
   * - M04
     - ``vn_seq``
     - Commit-launched flag resets to one
     - ``test-commit_srst-mem``
     - killed
   * - M05
     - ``vn_seq``
     - Modulation check of a push inverted
     - ``test-commit_srst-mem``
     - killed
   * - M06
     - ``vn_rdma``
     - Final error flag resets to one
     - ``equiv-reset``
     - equivalent
   * - M07
     - ``vn_wdma``
     - Start no longer clears the write side
     - ``test-soft_reset-mem``
     - killed
   * - M08
     - ``vn_ram_1r1w``
     - Assertion reset tied low
     - ``equiv-settled``
     - equivalent
   * - M09
     - ``vn_coef_shadow``
     - Byte write of a butterfly tap merges another tap
     - ``test-coef_access-mem``
     - killed
   * - M10
     - ``vn_rdma``
     - Byte count of the last beat inverted
     - ``test-mem_slverr-mem``
     - killed
   * - M11
     - ``vn_regs``
     - BFLY_COEF_RD accepts tap 31
     - ``test-coef_access-mem``
     - killed
   * - M12
     - ``vn_sin``
     - Stop request never set
     - ``test-sin``
     - killed
   * - M13
     - ``vn_seq``
     - Coefficient-init check of a push inverted
     - ``test-commit_srst-mem``
     - killed
   * - M14
     - ``vn_sin``
     - Abort flag resets to one
     - ``test-sin``
     - killed
   * - M15
     - ``vn_wdma``
     - Abort flag resets to one
     - ``test-soft_reset-mem``
     - killed
   * - M16
     - ``vn_aaf``
     - Lanes never marked clean
     - ``test-short_records-mem``
     - killed
   * - M17
     - ``vn_bps_dist``
     - Double-rate flag resets to one
     - ``test-bps``
     - killed (CI)
   * - M18
     - ``vn_prbs_check``
     - Block error sum subtracts the reference count
     - ``test-cycle_slip-mem``
     - killed
   * - M19
     - ``vn_farrow``
     - Wrong shift of the first term
     - ``test-resampler``
     - killed (CI)
   * - M21
     - ``vn_prbs_check``
     - Three-bit count subtracts one bit
     - ``test-cycle_slip-mem``
     - killed
   * - M22
     - ``vn_dcgain``
     - Negative DC saturation gives zero
     - ``test-dc_limits-mem``
     - killed
   * - M23
     - ``vn_side_delay``
     - Data marked present on any non-lead-in slot
     - ``test-taps_commit-mem``
     - killed
   * - M24
     - ``vn_ingest``
     - Beats accepted outside the run state
     - ``test-queue8-mem``
     - killed
   * - M25
     - ``vn_rs_buffer``
     - Retired count decreases
     - ``test-resampler``
     - killed (CI)
   * - M26
     - ``vn_aaf``
     - First-group flag taken without valid
     - ``test-short_records-mem``
     - killed
   * - M27
     - ``vn_ingest``
     - Record-start flag resets to one
     - ``waived``
     - waived
   * - M28
     - ``vn_resampler``
     - Placement valid resets to one
     - ``test-resampler``
     - killed (CI)
   * - M29
     - ``vn_bps_dist``
     - Second-stage valid resets to one
     - ``test-bps``
     - killed (CI)
   * - M30
     - ``vn_resampler``
     - Tap index sum becomes a difference
     - ``test-resampler``
     - killed (CI)
   * - M31
     - ``vn_bps_window``
     - Half-window offset of a bank position added instead of subtracted
     - ``test-bps``
     - killed
   * - R01
     - ``vn_deskew``
     - The first lane past a group's count passed on instead of cleared
     - ``test-deskew_dc-mem``
     - killed

Rows marked (CI) belong to the resampler and phase-search units, which ``make mutants`` already
ran against their unit testbenches, and were not run again with the other rows. Every other row
was run through ``run.py`` under the simulator, with the outcome listed. M17, M29 and M31 were run
again after the phase search changed. After the anti-alias filter and the resampler widened to 13
bits, M16 and M26 (anti-alias filter) and M19, M25, M28 and M30 (resampler) were run again and
killed. The other rows have not been run on the 13-bit tree. R01 was run on the present tree,
and on the unchanged tree its test passes in both builds.

Unpacking clears the lanes past a beat's count as deskew does. The same fault there (the first
lane past the count passed on, ``vn_ingest.sv``, run as a probe outside the table) passes
``deskew_dc``, ``deskew`` and ``packing``, and no output can show it. A full 16-bit beat holds 8
samples and its lanes from 8 on are zero before the clear. A shorter beat can only be a record's
last, and there the lane enters the deskew history, which no later group of the record reads,
while deskew clears it from the aligned lanes. The same fault in the DC stage's clearing
(``vn_dcgain.sv``) fails ``deskew`` and ``deskew_dc``.

M20 (the static width check of the adder tree firing at exact width) left the table because its
copy does not elaborate, and M31 was drawn in its place by ``draw.py`` with the same seed file.
M27 is waived, with the reason in ``waivers.tsv``. M27 makes the one-clock delayed record
start of ingest fire once after a hardware reset, when the captured settings are still at their
reset value, so the DC and gain loops load what they already hold. The proof with the loops as
black boxes shows only that load pulse at their pins, and the proof with the loops built in ended
without an answer after 20 minutes.

Only the unit testbench kills M12. In the stream build no top-level test can raise ``stop_i``
of the stream input, because the sequencer raises ``src_stop_o`` only after a write error and the
stream output reports none. ``mem_stop`` drives the same stop in the memory build, where it
reaches the read DMA instead.

Synthesis
---------

``make synth`` synthesizes every unit alone and the core and both builds at full size, at the
slow corner, and writes ``build/syn/summary.txt`` (Timing constraints, Results). Above about 4
million cells synthesis builds some modules apart and leaves the slack of paths across their
borders unknown, so the core and both builds are also timed as whole netlists, and the summary
fails a line whose borders are unknown and not timed that way.

``make synth`` reads ``syn/vn_eq_synth.sdc`` beside the block's constraints: a limit of 10 loads
per net, under which synthesis builds the buffer trees of wide data nets into the netlist, so that
the timing as a whole times them as layout will have them. The clock and the asynchronous reset
nets, which synthesis leaves to layout, are ideal in that timing (Timing constraints, Results).

One plain ``make synth`` on the present tree took 75 minutes on 8 cores and failed. Every unit
and the core and both builds meet the clock on the estimate, and vn_adapt, which missed by 7.3 ps
on the tree before, meets it by 35.1 ps, because the scheduler's landing compares are now made a
clock ahead. The core and both builds miss the clock in the timing as a whole, which the summary
takes for their verdict. Slack is in picoseconds; the units are not timed as a whole by
``make synth``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Estimate slack
     - Netlist slack
     - Timing as a whole
   * - vn_ctrl
     - 59,956
     - 85.9
     - 61.1
     - not run
   * - vn_ingest
     - 306,363
     - 17.0
     - -134.1
     - not run
   * - vn_resampler
     - 420,936
     - 2.2
     - -219.2
     - not run
   * - vn_mimo
     - 1,065,808
     - 6.7
     - -264.2
     - not run
   * - vn_butterfly
     - 978,276
     - 2.0
     - -346.2
     - not run
   * - vn_adapt
     - 1,252,014
     - 35.1
     - -205.6
     - not run
   * - vn_foe
     - 88,800
     - 23.4
     - -173.0
     - not run
   * - vn_bps
     - 390,801
     - 168.3
     - 51.3
     - not run
   * - vn_decide
     - 32,379
     - 7.0
     - -68.0
     - not run
   * - vn_stats
     - 20,616
     - 34.3
     - -348.1
     - not run
   * - vn_outq
     - 14,222
     - 10.7
     - 343.9
     - not run
   * - vn_rdma
     - 25,368
     - 1.6
     - -4.3
     - not run
   * - vn_wdma
     - 51,823
     - 70.5
     - 447.9
     - not run
   * - vn_sin
     - 5,585
     - 16.6
     - -59.7
     - not run
   * - vn_sout
     - 1,413
     - 286.8
     - 359.3
     - not run
   * - vn_eq_core
     - 4,688,721
     - 89.2
     - -181.7
     - -181.7
   * - vn_eq_mem_top
     - 4,783,957
     - 100.2
     - -131.5
     - -131.5
   * - vn_eq_stream_top
     - 4,709,379
     - 61.8
     - -134.8
     - -134.8

The timing as a whole takes wires by fan-out and the clock as ideal, where the estimate takes the
layout estimate of synthesis, so the two can differ. The core misses by 181.7 ps on the MIMO
filter's products (a coefficient register through the partial products and a final carry chain of
about 20 full-adder cells to ``prod_q``), the memory build by 131.5 ps on a product of the
frequency estimator, and the stream build by 134.8 ps on the MIMO products. Of the core's 741
failing ends, 281 lie in the MIMO filter (worst -181.7 ps), 264 in the butterfly (-115.8), 125 in
the resampler (-104.2), 54 in the adaptation engine (-100.2), 14 in the frequency unit (-110.6) and
3 in ingest (-32.0). Each of these units meets the clock in its own layout (Layout), where repair
rebuilds such chains. A product split over two registers into the adder tree behind it would
mend these paths in the RTL; it is not built (README, Known issues).

Two rounds before, on the tree before the short loop's registered history read, without the
fan-out limit and with the timing as a whole taking every net as written:

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Estimate slack
     - Netlist slack
     - Timing as a whole

   * - vn_ctrl
     - 54,892
     - 31.4
     - 82.3
     - 82.3
   * - vn_ingest
     - 274,285
     - 8.9
     - -101.7
     - -104.8
   * - vn_resampler
     - 373,968
     - 9.9
     - -247.1
     - -247.1
   * - vn_mimo
     - 918,117
     - 10.5
     - -283.1
     - -283.2
   * - vn_butterfly
     - 854,579
     - 2.5
     - -370.3
     - -370.3
   * - vn_adapt
     - 1,117,738
     - 27.2
     - -3,423.7
     - -3,423.7
   * - vn_foe
     - 82,069
     - 1.0
     - -190.4
     - -190.4
   * - vn_bps
     - 377,954
     - 145.9
     - -3,719.6
     - -25,500.3
   * - vn_decide
     - 29,415
     - 1.6
     - -68.5
     - -68.5
   * - vn_stats
     - 19,469
     - 55.8
     - -325.5
     - -325.5
   * - vn_outq
     - 12,460
     - 35.2
     - 418.6
     - 171.2
   * - vn_rdma
     - 22,480
     - 58.0
     - 136.4
     - 136.4
   * - vn_wdma
     - 46,199
     - 21.1
     - -933.6
     - -933.6
   * - vn_sin
     - 5,075
     - 89.6
     - 171.4
     - 48.2
   * - vn_sout
     - 1,286
     - 252.2
     - 330.7
     - 330.7

The timing as a whole of that table was run with ``tools/synth_whole.tcl`` by hand on each unit
netlist. It found negative slack wherever one register drove many pins through an unbuffered net,
the worst the phase search window's write pointer (-25,500 ps). On the present tree
``vn_adapt_short`` has its history read address formed a clock ahead in registers (Timing
constraints, Fan-out). A full run of ``make synth`` on an earlier tree (28d1f1d, 73
minutes on 8 cores) synthesized the core (4,163,754 cells), the memory build (4,253,051) and the
stream build (4,192,006), each met on its estimate (53.3, 52.5 and 68.9 ps), and timed them as a
whole with every net as written: -24,941 ps for the core on the window pointer, -1,072,651 ps
for the memory build and -1,068,120 ps for the stream build on the reset synchronizer's net.
``vn_adapt`` missed the clock there. The lines of that summary for vn_foe, vn_bps, vn_decide,
vn_stats, vn_outq, the bus units and the stream units match the table above.

Layout
------

``make pnr`` synthesizes each unit of ``syn/layout/units.txt`` for layout and places and routes it
with the OpenROAD flow scripts on ASAP7, from one configuration (``syn/layout/config.mk``) and one
SDC (``syn/vn_eq.sdc``), and reads the reports into ``build/pnr/summary.txt``. The builds are laid out
unit by unit, because each is over 3 million cells. The control and bus units, the frequency unit,
the decision unit and the statistics unit are laid out whole. The ingest, resampler, MIMO filter,
butterfly, adaptation engine and phase search are laid out by their submodules, each at its
default parameters, because they have no size parameters. A submodule past 40,000 cells that
cannot be split further is laid out whole, as are the product arrays of the MIMO filter and the
butterfly. The own logic of the two builds, the core, the ingest, resampler, phase search and
adaptation engine, and of the engine's gradient and calibration parts is laid out as a unit of
its own, with its submodules as black boxes whose pins become ports. ``make pnr-summary`` fails
when a module that either build elaborates lies in no unit of the list (Timing constraints,
Layout). A unit passes with every net routed, no router DRC violation, and no negative setup or
hold slack at the slow (WC) and fast (BC) corner at 2,500 ps, recovery and removal at the reset
pins included. Cells include the buffers that layout adds. Slack is in picoseconds, area in um2.

Present constraints
~~~~~~~~~~~~~~~~~~~

The constraints give every data input a minimum delay of 20 ps and every output a minimum delay of
-20 ps, and time the release of ``rst_ni`` in every unit (Timing constraints, Port delays and False
paths). Every unit of ``syn/layout/units.txt`` was synthesized and laid out on the present RTL
by the rules of ``make pnr`` (its per-unit targets, under make -j with 2 or 4 cores a run, in
place of one plain ``make pnr``), and the rows below are ``make pnr-summary`` over those runs,
which passes. vn_adapt (own logic), vn_adapt_sched and vn_adapt_short were laid out last, on the
kept copies of the butterfly select and tap masks, with the pin groups and the die of 880 um of
vn_adapt (own logic); the other 52 units were laid out in the round before on RTL that this
round leaves as it was, and were not run again. Hold buffers are counted among the cells. Slack
is in picoseconds, area in um2.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - Hold buffers
     - Area
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - Result
   * - vn_outq
     - 19,797
     - 11
     - 6,042
     - 6,523.8
     - 681.8
     - 71.2
     - 1,069.8
     - 23.6
     - pass
   * - vn_sout
     - 3,106
     - 0
     - 1,094
     - 320.5
     - 313.4
     - 59.9
     - 383.8
     - 29.5
     - pass
   * - vn_sin
     - 9,356
     - 0
     - 2,964
     - 1,141.4
     - 256.7
     - 76.8
     - 352.4
     - 29.3
     - pass
   * - vn_rdma
     - 35,331
     - 17
     - 10,089
     - 10,552.3
     - 339.6
     - 79.2
     - 910.4
     - 24.4
     - pass
   * - vn_wdma
     - 65,394
     - 76
     - 14,480
     - 15,193.2
     - 621.1
     - 58.3
     - 1,039.4
     - 23.3
     - pass
   * - vn_ctrl
     - 77,492
     - 0
     - 5,729
     - 10,570.1
     - 267.7
     - 44.2
     - 884.0
     - 23.6
     - pass
   * - vn_decide
     - 38,843
     - 0
     - 5,270
     - 5,110.8
     - 358.5
     - 83.1
     - 932.0
     - 27.3
     - pass
   * - vn_foe
     - 97,786
     - 0
     - 10,306
     - 13,237.0
     - 203.9
     - 68.7
     - 843.9
     - 26.5
     - pass
   * - vn_stats
     - 32,100
     - 36
     - 5,980
     - 123,519.4
     - 153.9
     - 76.9
     - 280.0
     - 9.1
     - pass
   * - vn_eq_mem_top (own logic)
     - 3,133
     - 0
     - 2,366
     - 266.6
     - 314.8
     - 83.8
     - 388.3
     - 31.8
     - pass
   * - vn_eq_stream_top (own logic)
     - 2,621
     - 0
     - 1,981
     - 222.9
     - 314.6
     - 84.0
     - 388.2
     - 31.8
     - pass
   * - vn_eq_core (own logic)
     - 2,243
     - 0
     - 1,699
     - 190.5
     - 315.3
     - 77.5
     - 388.5
     - 30.0
     - pass
   * - vn_ingest (own logic)
     - 12,085
     - 0
     - 5,970
     - 1,238.1
     - 207.1
     - 66.9
     - 334.6
     - 27.9
     - pass
   * - vn_resampler (own logic)
     - 34,491
     - 0
     - 7,758
     - 3,985.0
     - 74.6
     - 70.8
     - 262.9
     - 28.0
     - pass
   * - vn_bps (own logic)
     - 32,322
     - 0
     - 12,351
     - 3,891.2
     - 23.6
     - 79.4
     - 238.6
     - 26.9
     - pass
   * - vn_adapt (own logic)
     - 167,855
     - 0
     - 84,966
     - 14,024.7
     - 59.1
     - 65.7
     - 210.0
     - 23.8
     - pass
   * - vn_adapt_grad (own logic)
     - 56,858
     - 0
     - 29,436
     - 4,600.9
     - 111.7
     - 33.4
     - 254.2
     - 15.7
     - pass
   * - vn_adapt_cal (own logic)
     - 29,323
     - 0
     - 20,948
     - 2,379.4
     - 96.0
     - 22.1
     - 264.5
     - 7.4
     - pass
   * - vn_adapt_short (own logic)
     - 224,052
     - 0
     - 103,373
     - 24,044.1
     - 59.9
     - 60.6
     - 246.3
     - 17.1
     - pass
   * - vn_deskew
     - 40,232
     - 0
     - 7,393
     - 5,352.1
     - 730.8
     - 77.1
     - 1,098.9
     - 26.4
     - pass
   * - vn_dcgain
     - 56,843
     - 0
     - 2,946
     - 7,611.2
     - 114.8
     - 69.0
     - 312.0
     - 25.8
     - pass
   * - vn_aaf
     - 276,230
     - 0
     - 2,724
     - 38,500.0
     - 163.6
     - 72.8
     - 796.4
     - 24.1
     - pass
   * - vn_bps_argmin
     - 6,783
     - 0
     - 357
     - 704.2
     - 143.6
     - 68.1
     - 817.0
     - 27.8
     - pass
   * - vn_bps_unwrap
     - 416
     - 0
     - 113
     - 44.8
     - 571.9
     - 66.8
     - 1,025.9
     - 30.0
     - pass
   * - vn_carrier_rot
     - 2,903
     - 0
     - 196
     - 389.4
     - 535.0
     - 62.7
     - 1,134.8
     - 28.9
     - pass
   * - vn_add_tree
     - 573
     - 0
     - 59
     - 68.1
     - 562.3
     - 72.3
     - 1,021.7
     - 28.9
     - pass
   * - vn_side_delay
     - 93
     - 0
     - 22
     - 10.6
     - 282.4
     - 61.1
     - 370.1
     - 29.6
     - pass
   * - vn_farrow
     - 3,529
     - 0
     - 343
     - 474.0
     - 315.4
     - 66.5
     - 1,023.9
     - 28.1
     - pass
   * - vn_rs_nco
     - 11,975
     - 0
     - 2,328
     - 1,571.6
     - 234.3
     - 77.8
     - 334.8
     - 28.4
     - pass
   * - vn_rs_loop
     - 2,898
     - 0
     - 334
     - 358.9
     - 3.5
     - 60.4
     - 226.7
     - 15.4
     - pass
   * - vn_ted_pull
     - 107,882
     - 0
     - 5,317
     - 14,661.1
     - 104.5
     - 51.7
     - 780.9
     - 26.7
     - pass
   * - vn_adapt_seq
     - 8,616
     - 0
     - 1,810
     - 1,049.0
     - 70.2
     - 69.5
     - 291.0
     - 27.3
     - pass
   * - vn_adapt_ctl
     - 12,041
     - 0
     - 1,794
     - 1,561.0
     - 128.7
     - 69.0
     - 307.6
     - 27.2
     - pass
   * - vn_adapt_ctap
     - 7,396
     - 0
     - 442
     - 945.7
     - 308.2
     - 78.1
     - 998.5
     - 26.2
     - pass
   * - vn_adapt_sched
     - 98,185
     - 0
     - 42,503
     - 8,781.0
     - 165.4
     - 64.1
     - 310.9
     - 20.6
     - pass
   * - vn_adapt_snap
     - 67,377
     - 0
     - 28,234
     - 7,449.9
     - 186.2
     - 63.2
     - 865.3
     - 27.2
     - pass
   * - vn_adapt_err
     - 33,481
     - 0
     - 5,982
     - 4,345.8
     - 247.6
     - 75.0
     - 346.1
     - 25.7
     - pass
   * - vn_adapt_grad_scale
     - 18,614
     - 0
     - 1,029
     - 2,229.3
     - 189.4
     - 64.2
     - 828.1
     - 29.1
     - pass
   * - vn_adapt_hist
     - 10,750
     - 13
     - 2,578
     - 4,873.5
     - 845.5
     - 67.1
     - 1,123.7
     - 19.5
     - pass
   * - vn_adapt_cal_tone
     - 24,868
     - 0
     - 1,702
     - 3,346.0
     - 82.1
     - 74.6
     - 264.5
     - 26.3
     - pass
   * - vn_adapt_cal_skew
     - 8,998
     - 0
     - 252
     - 1,158.2
     - 143.7
     - 68.3
     - 295.0
     - 29.3
     - pass
   * - vn_adapt_cal_sched
     - 1,398
     - 0
     - 147
     - 161.3
     - 60.7
     - 64.5
     - 260.6
     - 29.6
     - pass
   * - vn_adapt_cal_iq
     - 23,100
     - 0
     - 2,272
     - 3,222.3
     - 215.0
     - 75.2
     - 1,205.7
     - 26.3
     - pass
   * - vn_adapt_cal_store
     - 954
     - 0
     - 116
     - 115.7
     - 258.3
     - 53.5
     - 867.9
     - 28.1
     - pass
   * - vn_adapt_cal_image
     - 44,025
     - 0
     - 3,012
     - 5,342.5
     - 114.8
     - 78.5
     - 791.9
     - 25.6
     - pass
   * - vn_adapt_cal_view
     - 895
     - 0
     - 315
     - 102.4
     - 271.9
     - 56.8
     - 363.5
     - 28.7
     - pass
   * - vn_rs_buffer
     - 100,842
     - 0
     - 11,986
     - 13,127.7
     - 622.9
     - 75.8
     - 1,034.8
     - 28.0
     - pass
   * - vn_ted
     - 106,516
     - 0
     - 2,730
     - 14,823.1
     - 454.8
     - 83.3
     - 956.6
     - 26.1
     - pass
   * - vn_bps_window
     - 121,287
     - 240
     - 19,170
     - 38,606.0
     - 73.7
     - 57.0
     - 785.7
     - 19.6
     - pass
   * - vn_bps_dist
     - 127,075
     - 0
     - 9,095
     - 17,319.3
     - 854.0
     - 71.9
     - 1,174.0
     - 24.7
     - pass
   * - vn_mimo
     - 1,202,374
     - 0
     - 117,562
     - 165,542.5
     - 61.6
     - 21.1
     - 688.6
     - 13.4
     - pass
   * - vn_butterfly
     - 1,109,487
     - 0
     - 97,273
     - 152,365.6
     - 37.1
     - 23.2
     - 767.9
     - 13.6
     - pass
   * - vn_adapt_grad_drain
     - 143,401
     - 0
     - 54,785
     - 17,264.3
     - 849.5
     - 46.6
     - 1,129.1
     - 22.1
     - pass
   * - vn_adapt_grad_mimo
     - 268,814
     - 13
     - 16,994
     - 41,604.9
     - 138.4
     - 66.5
     - 818.0
     - 25.5
     - pass
   * - vn_adapt_grad_bfly
     - 402,694
     - 28
     - 31,449
     - 61,257.4
     - 233.2
     - 64.0
     - 837.2
     - 21.2
     - pass


vn_adapt (own logic) meets setup by 59.1 ps at the slow corner, where the run of the round before
missed by 1,709.9 ps: there the butterfly write select entered as a single box pin of the
scheduler, which the layout takes as an input port 1,000 ps after the clock, and a chain of
buffers and inverters carried it across a die of 1,500 um to the multiplexers of the butterfly
increment and write buses, 2,373 ps from port to port against the 450 ps that the two port delays
leave. Three runs on the present RTL, each read with ``syn/layout/pnr_report.py``:

.. list-table::
   :header-rows: 1

   * - Floorplan of vn_adapt (own logic)
     - Setup WC
     - Setup BC
     - Worst path
   * - die 1,500 um, pins on M4 and M5
     - -584.5
     - -187.1
     - a tap's select and mask pins through its multiplexers to ``bfly_inc_o``
   * - die 1,500 um, pins on M4 and M5, pin groups
     - -138.6
     - 61.4
     - ``bfly_wr_valid_o`` from the scheduler's valid; the vector index handed to the boxes
   * - die 880 um, pins on M4 to M7, pin groups (present)
     - 59.1
     - 210.0
     - ``bfly_wr_valid_o`` from the scheduler's valid

The copies alone left each tap's pins wherever the pin placer put them; the groups place each
tap's outputs beside its inputs (``layout/pin_groups.tcl``, syn/README.rst), and the smaller die
shortens the paths between ports that no group holds, the butterfly write strobe and the vector
index that the engine hands to its boxes among them. In the second run 29 endpoints missed, all
paths from port to port. Hold is met in all three. Beside ``make test``, the scheduler and output
multiplexers before and after the copies were compared outside the repository, in simulation on
the stimuli of ``make test-adapt`` and in a formal comparison (no difference within 19 clocks at
full width, and proved by induction with the accumulators cut to 2 bits and the short loop's mask modelled); neither is kept.

In the round before, the first run of vn_adapt (own logic) was stopped by the out-of-memory killer
in its clock tree step at 12.1 GB, beside the butterfly's layout. A first batch of runs stopped on a full
disk, with vn_mimo's stage databases at 28 GB; the flow rule now deletes them when a run ends
(``tools/README.rst``), and those units were run again. vn_mimo and vn_butterfly, each over a
million cells after layout, took 18.6 and 17.9 GB at their largest, and vn_adapt (own logic) 15.2 GB.
On the die of 880 um, vn_adapt (own logic) takes 4.8 GB and 14 minutes.

The layouts of vn_adapt_sched and vn_resampler run at 2% and 25% utilization for their ports
(``syn/layout/config.mk``). The butterfly gradient engine of the short loop is a box of
vn_adapt_short and is laid out only at its default parameters, in vn_adapt_grad_bfly.

Netlist checks
--------------

Every present layout of the 55 units (Layout) was run through ``make pnr-equiv-<unit>``, one unit
at a time with 2 threads, and each verdict below was read from the unit's ``verdict`` file. The
rows of the first table after these are of earlier layouts and are kept for their history.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Units
     - Result
   * - vn_adapt (own logic, compared at its box pins), vn_adapt_sched and vn_adapt_short (own
       logic), laid out last
     - equivalent in 485 s, 9 s and 202 s
   * - the other 52 units, laid out before the last change of the adaptation engine, but for
       vn_adapt_cal_image and vn_adapt_err; the own logic of units with black boxes compared at
       their box pins
     - equivalent, 1 s to 706 s each (vn_mimo 631 s, vn_butterfly 706 s)
   * - vn_adapt_cal_image
     - undecided within the budget (3,068 s), so not proved
   * - vn_adapt_err
     - not decided: its run (budget 3,600 s) was cut off by a restart of the machine before it
       ended, and the layout folder went with it, so it was not run again; an earlier layout of
       this unit gave no answer within 3,088 s

These checks run outside CI, beside layout. ``make pnr-equiv-<unit>`` proves the routed netlist of
a unit equal to its RTL, with the RAM macros compared at their pins, and only a proof counts. A
difference, an answer not reached within the budget of 3,600 s or a missing netlist fails.
``make gate`` runs the top-level test ``short_records`` on the synthesized netlist of each build,
and a start from unknown state (``dv/gate/vn_gate_xstart_mem.sv`` and
``vn_gate_xstart_stream.sv``). The gate-level runs take every register from X, without random
initial state. The X-start testbenches hold reset, release it, and run register writes and reads
(ID, STATUS, REC_RATIO and INT_ENABLE against the register map, and an unmapped address that must
answer SLVERR), and assert on every clock after the release that every ready, valid, response and
interrupt output of the build is 0 or 1.

``make gate-unit-vn_ted_pull`` and ``make gate-unit-vn_resampler`` run the unit testbenches
``tb_ted`` and ``tb_resampler`` with the routed netlist of the unit in place of its RTL, from X,
against the model's expected values. The boxes of ``vn_resampler`` are put back around its
routed netlist, each from its own routed netlist where one exists and from the RTL otherwise, and
a missing netlist, a mismatch or a run without the testbench's pass line fails.

The bound monitors name RTL signals, so the gate-level test runs without them. The testbench then
cannot count the bytes that entered ingest, so it prints that the count was not checked, and a
test that cuts a record short fails instead.

.. list-table::
   :header-rows: 1
   :widths: 40 36 24

   * - Check
     - Result
     - Make target
   * - Routed netlist equal to its RTL from reset, the units and submodules of the first
       table under the earlier constraints (Layout) other than vn_adapt_err and vn_foe (25 of 27)
     - equivalent, 3 s to 435 s each for the control, bus, decision and ingest units
     - ``make pnr-equiv-<unit>``
   * - Routed netlist equal to its RTL from reset, vn_adapt_err and vn_foe
     - no answer within 1,500 s (vn_adapt_err none within 3,088 s either), so not proved
     - ``make pnr-equiv-vn_adapt_err``, ``make pnr-equiv-vn_foe``
   * - Routed netlist equal to its RTL from reset, units laid out on the present RTL without
       black boxes: vn_ctrl, vn_decide, vn_foe, vn_aaf, vn_farrow, vn_rs_nco (3 s on its present
       layout), vn_rs_loop,
       vn_rs_buffer, vn_ted, vn_bps_window, vn_adapt_seq, vn_adapt_sched, vn_adapt_hist,
       vn_adapt_grad_drain and vn_adapt_grad_mimo (15 units)
     - equivalent, 5 s to 361 s each
     - ``make pnr-equiv-<unit>``
   * - Routed netlist equal to its RTL from reset, vn_ted_pull
     - equivalent in 91 s on the present layout, with the unknown value of a read past the last
       entry of the sub-block store taken as any value (tools/README.rst gives the setting and
       why). With that value held unknown no answer came within the budget (3,183 s on the
       layout before)
     - ``make pnr-equiv-vn_ted_pull``
   * - Routed netlist equal to its RTL from reset, units laid out in the round before without
       black boxes
     - 24 equivalent, 0 s to 61 s each. vn_adapt_cal_image gave no answer within 1,538 s and was
       stopped, and vn_adapt_err none within 600 s, so these two are not proved. vn_stats,
       vn_wdma and vn_bps_dist were not run
     - ``make pnr-equiv-<unit>``
   * - Routed netlist equal to its RTL from reset, the own logic of units laid out with black
       boxes, compared at the box pins: vn_eq_core, vn_ingest, vn_bps, vn_resampler and
       vn_adapt_grad
     - equivalent, 10 s to 842 s each (vn_resampler 117 s on its present layout). The boxes are proved in their own layouts. Two faults
       planted in copies of the routed netlist of vn_bps as a deliberate test of the check (two
       nets swapped at a box port, one register input inverted) were each found different
     - ``make pnr-equiv-<unit>``
   * - Routed netlist equal to its RTL, the own logic of vn_eq_mem_top, vn_eq_stream_top,
       vn_adapt_cal and vn_adapt_short
     - not run on the layouts of this table; proved on the present ones (table above)
     - ``make pnr-equiv-<unit>``
   * - Start from unknown state, memory and stream build
     - every control output known on all 72 clocks after reset, through 4 writes and 7 reads. A
       data output still X at the end shows that the run started from X
     - ``make gate-xstart-mem``, ``make gate-xstart-stream``
   * - ``short_records`` on the synthesized netlist, memory and stream build
     - pass on both builds, 12 records each compared with the model without a mismatch (734 s and
       560 s). The ingest byte count is reported as not checked.
     - ``make gate-test-mem``, ``make gate-test-stream``
   * - Unit testbench on the routed netlist, vn_ted_pull and vn_resampler
     - ``tb_ted`` passes 43 records with 4,375,956 checks on the present routed netlist of
       vn_ted_pull in 24 s. ``tb_resampler`` passes 104 records with 1,869,290 checks on the
       routed netlist of vn_resampler's own logic with vn_ted_pull from its present routed
       netlist and the other boxes from the RTL, in 18 s (vn_resampler laid out again for it,
       with the same figures as in Layout, because its own logic did not change). With the
       layout before, vn_rs_nco also came from its routed netlist. On the layout's
       synthesized netlist of vn_ted_pull of the tree before, one gate changed in a copy (an OR
       made an AND, or an XOR an XNOR) fails ``tb_ted``, and one box-pin bit moved in a stand-in
       for the routed netlist of vn_resampler fails ``tb_resampler``
     - ``make gate-unit-vn_ted_pull``, ``make gate-unit-vn_resampler``

On the memory build synthesized before the short loop's registered read (Synthesis),
``short_records`` passed at gate level in 551 s with 12 records and no mismatch, and the start
from X failed on the readback of INT_ENABLE (0x01ff07ff against the 0x00ff07ff of the gate
testbench, which lacked ACQ_FAIL, bit 24). The register map makes bits 10:0 and 24:16 storage, so
the testbench was at fault, and it now expects that mask (0x01ff07ff). On the RTL of
the stream build the start from X passes, and the former mask fails it on the same readback. It
has not been run on a netlist since, and the stream build's netlist was not run. The build rows
above are of the earlier runs. The netlists of these runs were synthesized from the tree before the anti-alias filter, the
resampler, the MIMO input and the adaptation engine's MIMO history widened to 13 bits, and before
the sequencer's commit assertion changed (an assertion is not synthesized) and, for the memory
build, before the port delays moved to a virtual clock.
