Design review
=============

The plan was reviewed before design work by working concrete cases through it. Each row gives the
failing case, its severity, the fix taken into the design and the test or run that covers it. Rows
1 to 8 come from that review and rows 9 to 13 from a second reading of the plan against the
requirements. Rows 14 to 16 came from reading the landed design and the specifications of the
closed loops and the phase search against the accuracy target, before their RTL was changed. Rows
17 to 21 came from a reading of the redesigned acquisition in the plan against the requirements.
Their fixes were first built in the double-precision twin and are now in the specification, the
model and the RTL. Rows 22 to 24 are faults found later in tests of the landed design. Rows 25 to
29 came from a reading of the first-stage calibration, the skew alias and the short blind loop in
the plan. Their fixes were first built in the twin and are now in the specification, the model and
the RTL. Rows 30 to 33 came from a reading of the adaptation engine's RTL and row 34 from a review
of its restart points. Rows 35 and 36 were found by the fixed-point noise budget, row 37 by a unit
testbench and row 38 by a review of the widened RTL. Rows 39 to 42 came from a reading of the
held timing, the single gradient engine and the attempt budget in the plan. The fixes of rows 39
and 42 are in the design, and those of rows 40 and 41 are not built. Rows 43 to 48 are faults
found by top-level probes of the landed design with legal settings. The tests are described in the verification
plan. A top-level test runs under ``make test-<name>-mem`` or ``make test-<name>-stream``, and the
model measurements under ``make test-model``.

.. list-table::
   :header-rows: 1
   :widths: 4 38 12 26 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - Output credits came back as a fixed amount per popped vector while each vector retired
       more input samples (8 at 2 samples per symbol against 7 returned). A credit leaked per
       vector and ingest stopped for good after about 1,700 vectors.
     - Hang, both builds
     - The resampler returns r - S_min when it emits a vector that retired r samples, and the
       pop returns S_min. An assertion in ingest checks the credit counters at every record start.
     - throughput, loop_throughput, ratio_long (150,000 symbols at 5.377 samples per symbol with
       the timing loop closed, then a short record at 1.3137), mem_traffic and ratios, with the
       credit assertion at every record boundary
   * - 2
     - Units with look-ahead held the last vectors of a record, so the end mark never reached the
       output, or every record lost its tail and began with fill.
     - Hang or data loss
     - Sideband travels with its data, the resampler appends 11 flush vectors, lead-in and flush
       slots are dropped before the output queue, and the last vector carries its valid sample
       count.
     - short_records (minimum and odd lengths at 1.25, 2 and 8 samples per symbol, symbol counts
       and record separation)
   * - 3
     - A stream packet longer than its descriptor length shifted every later packet onto the next
       descriptor.
     - Silent misframing
     - On reaching the length, stream input keeps TREADY high and discards beats through TLAST,
       with a length-mismatch status.
     - stream_tlast
   * - 4
     - A soft reset while a commit marker was between units lost the marker. Commit busy never
       cleared, or the units ran a mix of old and new settings.
     - Wrong configuration or lock-up
     - Soft reset aborts the commit with a status bit and clears busy. Every record start loads the
       complete active set.
     - commit_srst
   * - 5
     - DC and gain loops in vector time saw a stall-dependent number of samples, so two runs of one
       record with different stalls gave different outputs.
     - Breaks bit-exactness
     - DC and gain run in sample time, per issued group with a fixed delay, with record-class
       settings.
     - rerun (one record under two latency and stall seeds, compared with each other and the model)
   * - 6
     - The host rewrote record settings for a later record while an earlier one was queued, and the
       earlier record started with a mix.
     - Wrong results, no status
     - Record-class settings are copied into the queue entry at push.
     - queue8
   * - 7
     - One read-modify-write per clock on a one-port histogram macro could count at most a quarter
       of the symbols.
     - Feature cannot work
     - Eight single-port copies per polarization, read on one clock and written on the next,
       summed on readout, read by the host only while stopped.
     - stats (bins equal the model's and add up to the symbol count, including a record that puts
       all four slots into one bin on every clock, SLVERR while counting), stats_hw_reset,
       stats_soft_reset
   * - 8
     - With 64 sample credits and an 8-clock ingest loop the sustained rate was about 2.8 symbols
       per clock per polarization, below the 3.8 target.
     - Throughput target missed
     - The resampler buffer holds 256 samples per tributary, above 8L + 32 for the counted loop.
     - throughput
   * - 9
     - At 8 samples per symbol the cubic interpolator keeps every fourth sample with nothing
       limiting the band before it, so receiver noise from four bands folds onto the signal and
       the in-band SNR drops by up to 6 dB.
     - Wrong measurement
     - A linear-phase low-pass filter on every tributary ahead of the resampler, with its set
       chosen by the oversampling ratio, its group delay removed and its flush group counted in
       the credits.
     - test_alias in the model tests (in-band SNR at 8 samples per symbol, with and without the
       filter), ratios (bit-exact at 1.25 to 8 samples per symbol)
   * - 10
     - A read error after the last full vector, or on the first beat, left no data vector to carry
       the end mark, so the record never completed.
     - Hang
     - The resampler holds each vector until the first sample of the next one is present or the
       input has ended, so the end mark always lands on a data vector, and a record with no
       samples gets one end vector with zero valid samples, which passes the output queue on a
       reserved entry.
     - mem_slverr, mem_decerr (errors on the first beat and mid-record), short_records
   * - 11
     - A soft reset in mid-packet let the rest of that packet run as the next record, so every
       later packet was one descriptor late, and the output could drop TVALID before TREADY and
       leave the aborted packet without TLAST.
     - Silent misframing
     - After a soft reset, stream input discards through TLAST if a packet was open. Stream
       output holds an offered beat until accepted and closes an open packet with an error-marked
       TLAST beat.
     - soft_reset (stream build)
   * - 12
     - A timing detector summed over both polarizations ahead of the equalizer has no output when
       the differential group delay is half a symbol, so the timing loop loses lock.
     - Loss of timing lock
     - The closed timing loop uses a Godard-type detector on the 2x2 matrix of self- and
       cross-polarization timing tones and takes the error from the phase of its determinant.
       The per-tributary tone matrix of row 20 has since replaced it.
     - loop_dgd (half a symbol of differential group delay with a polarization rotation and 0.4
       symbol of skew, bit-exact with the model), test_loops in the model tests (the loop
       settles)
   * - 13
     - A COMMIT made with no record running never completed, and one pending at a record end put
       its marker on a flush vector that could not reach the last unit.
     - Lock-up or mixed settings
     - Markers are placed only on data vectors. With no record running, or at a record end with
       the marker not yet placed, the pending set becomes active directly and busy clears before
       the next record starts.
     - commit_srst, taps_commit
   * - 14
     - The phase search quantized its distances to floor(e**2 / 64) in 4 bits, which is zero for
       errors under 8 and ties four neighbouring test phases, so on clean QPSK with a constant
       phase of 3 degrees the estimate sat 1.6 to 2.6 degrees off.
     - Accuracy loss
     - Exact squared distances of the error parts capped at 31 (11 bits), window sums of 17 bits.
       The cap has since been raised to 127 (15 bits, window sums of 21 bits), because at 31 a
       64-QAM symbol beyond the outer levels had the same distance at every test phase.
     - bps_small_phase (a constant phase of 3 degrees on QPSK and 16-QAM), test_bps_quant in the
       model tests (phases of 1 to 5 degrees, and a quantization cost against the unquantized twin
       of at most 0.1 dB)
   * - 15
     - The frequency estimator weighted every symbol pair by the eighth power of its magnitude
       with fixed shifts, so pairs on the inner rings rounded to zero and 84% of 64-QAM vectors at
       24 dB gave a zero sum. Small sums also reached the arctangent unscaled, with errors up to
       545 of 2**16.
     - Loop does not settle on 64-QAM
     - Each product is normalized to 16 bits before it is squared, and the normalization shifts in
       both directions, for the frequency estimator and the timing detector alike. The frequency
       estimator has since moved to one fixed scale per pair (row 17).
     - loop_foe (QPSK, 16-QAM and 64-QAM with 2 GHz at 64 GBd and offsets near plus and minus one
       eighth of the baud rate), test_loops in the model tests
   * - 16
     - CMA from center taps with 31 butterfly taps on PRBS-driven 16-QAM stalled near 11.5 dB where
       the least-squares limit is 28.9 dB, because the PRBS recursion ties each symbol to symbols
       inside the filter span, and the frequency loop closed from the start ran away while CMA
       wandered. Neither accuracy record locked in the block or in the twin.
     - Acquisition and accuracy targets missed
     - Partial. The accuracy and acquisition records first adapted with a short butterfly (9 taps
       for 16-QAM, 7 for 64-QAM), CMA then decision-directed, a faster first stage, and the
       frequency loop closed by a commit at vector 4,096. They now run the staged acquisition of
       rows 17 to 21 with stage 0 and 7 butterfly taps while blind (11 for 64-QAM). The 16-QAM
       record locks, the 64-QAM record and most acquisition draws still do not.
     - test_twin_chain in the model tests (butterfly CMA of the twin against a separate NumPy
       form), make accuracy, make acquisition
   * - 17
     - Each block of the frequency estimate wrote its own angle at gain 1, so only the last block
       counted. 16-QAM at 15 dB gives about half a corner pair per vector, which leaves 9.3e-4 turn
       per symbol of error after 1,024 vectors, and 28% of blocks exceed the 1e-3 that slips the
       phase search. 64-QAM would need 9,000 to 80,000 vectors.
     - No 64-QAM lock, 16-QAM slips
     - The fourth-power sum accumulates over all blocks of the frequency stage and its angle is
       loaded at each block end. Fine tracking in the decision-directed stage takes the phase
       search's unwrapped phase advance per block. The twin also showed that the power-of-two
       scaling of each pair biases the sum (-0.0743 read for -0.062 of the symbol rate), so every
       pair is summed at one fixed scale.
     - acq_freq (coarse estimate and frequency word against the model after the frequency stage
       and after tracking, QPSK, 16-QAM and 64-QAM at plus and minus 0.124 and 0.1249 of the baud
       rate), loop_foe and loop_commit (coarse and tracking modes), make test-foe (the frequency
       unit against a separate reference of its section), make acquisition
   * - 18
     - The controller read PRBS lock at interval ends in clock time. With a 60-clock input gap
       before vector 8,800 one run went data-aided at vector 8,800 and another at 8,888.
     - Outputs depend on stalls
     - Lock, hypothesis, loss of lock and the reference symbols leave the decision unit with their
       vector and are read with that vector's error. The phase search's phase travels with the
       vector into the frequency unit's tracking.
     - acq_rerun (one record through a lock and a loss of lock, run again with read latency and
       stalls in the memory build and with input gaps and output backpressure in the stream build,
       both runs equal to each other and to the model), acq_aided
   * - 19
     - With a delay of 96 vectors over an interval of 88, a restart applied 88 decision-directed
       errors of the failed coefficients to the new initial state, and a stage change or an
       initializing commit mixed stages the same way.
     - Each attempt starts off its listed state
     - Increments are tagged by stage and attempt, only current ones apply, and the smoothed
       measure restarts at every change.
     - acq_restart (coefficient log checked update by update across the restarts), acq_stages
       (every stage change by threshold and by limit), acq_monitor, acq_commit, and the run
       ``stages`` of make test-adapt
   * - 20
     - The pull-in measured the tone rotation from block start to end, which at 200 ppm turns 0.82
       turn in 512 vectors and loads -44 ppm. Skew between I and Q weakens a polarization's tone and
       nulls it at half a symbol. Even a perfect loop leaves the count one over when the timing
       ends where it started, because the count error lies in [-d, 1 - d) for a net timing change
       of d symbols.
     - Symbol slips, count invariant broken
     - Rate from lag products of sub-block sums 256 vectors apart, tones per tributary in a 4x4
       matrix, and a tracking target that walks to half a symbol after the start. Partial: the
       drift before the first correction is not made up on short records at positive offsets
       (see Known issues in the README).
     - pull_range, pull_low and pull_high (both ends of the tracking range at 2, 1.25 and 8
       samples per symbol, half a symbol of I-Q skew in one polarization, symbol count against
       the channel's true ratio), make test-resampler, make timing-twin. pull_short and record 2
       of loop_commit fail their count check on short records at positive offsets.
   * - 21
     - An offset of +0.1245 of the baud rate can be read a quarter of the baud rate off, and the
       phase search follows without a slip flag, so no hypothesis matches and restarts repeat it.
     - No lock near the range edge
     - After a timed-out attempt with the coarse estimate within the alias margin of the edge, the
       next attempt starts from the alias a quarter of the baud rate away.
     - acq_restart (alias restart at +0.1249 of the baud rate), acq_freq (plus and minus 0.124
       and 0.1249 for every format)
   * - 22
     - The sequencer asserted that a launched commit marker leaves the datapath no later than its
       record's end. A soft reset in mid-record clears the marker before the end reaches the
       sequencer, as the specification allows, and the assertion stopped the run.
     - False failure in simulation
     - The assertion is waived while the soft reset runs, where the commit is aborted instead.
     - make formal-sim (random simulation of the sequencer wrapper, 100,000 clocks)
   * - 23
     - A diverged equalizer can put out one constellation point on every symbol. The all-zero bit
       stream that results meets every PRBS recursion, so the checker locked on it and reported a
       bit error rate of zero.
     - False lock, wrong BER
     - A hypothesis passes a window only with 256 or more one bits among its checked bits, and a
       lock whose 31 seed bits are all zero is refused.
     - make test-prbs_zero-mem and make test-prbs_zero-stream (all-zero PRBS records, no lock
       read back), the PRBS checker's assertions on the lock rule, and ``test_datapath`` in
       make test-model (windows of 255 and 256 ones, zero seed refused, constant record)
   * - 24
     - The butterfly gradient formed e conj(X) with three multipliers and a pre-sum d - c of the
       input sample's parts. For a sample of -8192 - 8192j, which the MIMO output can take, the
       pre-sum reached 16,384 and wrapped, and the imaginary part of every increment that used
       the sample was off by -e.re * 2^15.
     - Wrong update, rare
     - The pre-sum is c - d, which stays in range, and the imaginary part subtracts its product.
     - make test-adapt-grad (runs ``random``, ``extremes``, ``edges`` and ``corner``, each with
       samples at -8192 - 8192j)
   * - 25
     - I-Q skews of 0.70 and 0.30 symbol in X and Y read as -0.30 and +0.30. An alias flip of
       every polarization near the edge at each timeout only ever loads (-0.30, +0.30) and
       (+0.70, -0.70), never the needed (+0.70, +0.30), so 19 to 28 of the 200 draws cannot lock.
     - Acquisition target missed
     - The aliases are scheduled from the attempt count, the polarization nearest half a symbol
       first, then the other, then both. An open eye without lock advances the alias schedule and
       a closed eye the initial butterfly state, except that the timeout of an attempt begun by an
       alias restart advances the alias while the list has entries left. The last rule came from
       the top-level test of the 0.7 and 0.3 pairing, which the schedule never reached without it.
     - cal_skew (0, plus and minus 0.45, 0.55 and 0.75 symbol in one polarization, read skew,
       candidates, alias list and loaded skew) and cal_pair (0.7 with 0.3), both builds, and the
       acquisition runs with misses classed by read skew (verification plan, Acquisition)
   * - 26
     - A restart from center taps after a wrong-alias attempt either cleared the calibrated first
       stage or kept an imbalance factor measured at the wrong pairing.
     - Restarts cannot succeed
     - The calibration results are stored per polarization, every restart reloads the first stage
       from them, and an alias restart reruns the imbalance step.
     - cal_restart, both builds, with the coefficient log checked update by update and the
       calibrated readout after the alias restart
   * - 27
     - A zero-lag cross factor subtracts the raw I from the deskewed Q, so at 0.8 symbol of skew
       and 8 degrees the nudge converges to 10.6 degrees and leaves -24.4 dB of image.
     - Biased readout
     - The cross filter is c times the partner's fractional-delay taps, and the channel generator
       applies the receiver's phase error before the tributary skew, the order the calibration
       assumes. The specification states the accuracy of the read skew and the factors.
     - cal_imbalance (0 and 0.8 symbol with 8 degrees and 1 dB) and cal_readout (two
       acquisition-like records), both builds, readouts within the specification's accuracy
   * - 28
     - At an interval of 8 vectors and 15 acquisition taps the engine would have to retire 15 real
       increments per clock, and the regressor histories were sized below the delay.
     - Overflow, or an interval the hardware cannot run
     - The short blind loop has its own sequencer, error queue and butterfly gradient engine at
       the butterfly output, which scales all 31 taps in 8 clocks, so K_min is 8 at every tap
       count. The blind delay is 96 or 32, and 32 needs the first stage frozen or held. The
       regressor histories hold 128 vectors. Other values are rejected at commit.
     - blind_short in ``make test-adapt`` (interval 8, delay 32, 31 taps) and acq_blind_short,
       both builds, with rejected commits of an unsupported delay and of a short delay with the
       first stage adapting
   * - 29
     - An initializing commit in the middle of a long record entered calibration with no pull-in
       blocks to read.
     - No lock after a mid-record initialization
     - The per-tributary tones are formed continuously in the resampler, and stage 0 accumulates
       over its own blocks from the vector it is entered, with a block limit and a weak-tone
       status bit.
     - cal_commit, both builds (commits during the pull-in, after it and in the decision-directed
       stage, each locking), and the tone port check of ``make test-resampler``
   * - 30
     - After an alias restart the controller took the updates decided before the restart's own
       vector as stage-1 updates, where the specification keeps stage 0 until its end. The blind
       update count rose by one, and with one CMA update per stage or no imbalance blocks the
       stages changed early.
     - Wrong step schedule and early stage changes after an alias restart
     - The controller holds stage 0 from an alias restart until stage 0 ends, or until the
       restart's own vector when no imbalance blocks are set, and counts blind updates only in
       stages 1 to 3.
     - cal_restart, both builds (two further records, one with a step change after one blind
       update, one without imbalance blocks and with one CMA update in stage 1)
   * - 31
     - A soft reset while a record start was between the MIMO input and the phase-search output
       left the generation counts of stage 0 and of the sequencer one apart, after which stage 0
       ignored every alias restart and never ended.
     - Adaptation stops after a soft reset until hardware reset
     - A soft reset sets both generation counts to zero.
     - clear_entry in ``make test-adapt``
   * - 32
     - An initializing commit on a record's first vector set no restart point, so vector 0 entered
       the first interval's sums.
     - Sums that differ from the specification's on a rare commit timing
     - The restart point of an automatic initializing commit is also set on the record's first
       vector, and the sums restart at every pending point.
     - first_commit in ``make test-adapt``
   * - 33
     - The short loop sums only the vectors that ran with the short delay, while the
       specification summed every vector of a mixed interval after a commit from delay 96 to 32.
     - Model and RTL differ on the first short update after the change
     - The specification and the model take the short loop's rule. The update values and measure
       still use every vector after the restart point.
     - acq_blind_short, both builds (its third record commits the short delay in stage 1 after
       blind stages at 96)
   * - 34
     - An initializing commit of a forced mode on the vector c at which a change or the end of
       stage 0 takes effect made the RTL drop that change's restart point c - 1 after the sums had
       already restarted there, while the model summed the vectors before c again. An automatic
       commit followed by a forced one on the next vector lost its point in the model and the RTL,
       and the specification's record-start wording set it to -1.
     - Sums and monitor decisions that differ from the specification's after a commit on a
       change vector
     - A commit drops only the points after c - 1. The specification keeps the points up to
       c - 1 and those of automatic commits, and states which of two commits on consecutive
       vectors sets r.
     - commit_points in ``make test-adapt`` (automatic commits on consecutive vectors and two
       vectors apart, the shortest stage-0 runs entered at both, forced commits at the end of
       stage 0 and at a stage change)
   * - 35
     - The resampler saturated its output at 12 bits, but the cubic interpolator overshoots the
       ingest range between samples at the rails of a clipping ADC. On 64-QAM the resampler lost
       0.35 dB, more than the whole accuracy target of 0.3 dB.
     - Accuracy target missed
     - The resampler's output and the MIMO input are 13 bits, and the output saturates at 13
       bits. A 12-bit input stays within -2560 to 2559 and is never saturated. The timing
       detector, the tones (31 bits) and the adaptation engine's MIMO history and gradient
       follow the new width.
     - The resampler's row of ``make noise-budget``, rs_headroom, both builds,
       ``make test-resampler``
   * - 36
     - The anti-alias filter saturated its output at 12 bits, which clipped its overshoot at 4
       samples per symbol and cost 0.27 dB on 64-QAM in the noise budget's front-end run.
     - Accuracy target missed
     - The filter's output is 13 bits without saturation. For any 12-bit input it lies within
       -3456 to 3455.
     - The filter's row of the front-end run of ``make noise-budget``, ``make test-aaf``,
       rs_headroom, both builds
   * - 37
     - With ``timing_pull_sub_log2`` 0, lag 1 and vectors on every clock, the timing detector's
       lag pass read a sub-block from its store one clock before the sub-block was written, so
       the pull-in rate came out as 0 where the model's was not.
     - Wrong pull-in rate on a rare setting
     - The pass operand is forwarded from the sub-block being written when the store has not
       yet taken it.
     - The detector testbench in ``make test-resampler`` (record with sub-blocks of one vector
       and lag 1)
   * - 38
     - The range check of the timing detector's sub-block sums fired on records longer than
       2**20 vectors. The vector count stops there, the sub-block sums then run on unread after
       the pull-in, and they pass 2**45.
     - A false assertion failure in long simulations
     - The sub-block range is checked only while the lag passes can read the sums, and the
       smoother's range on every used vector as before.
     - A run of the detector alone over 2**21 vectors of full-scale band-edge input, outside the
       tree, which fired before the fix. No test in the tree runs a record that long.
   * - 39
     - X at +0.62 symbol of I-Q skew reads -0.38 and Y at -0.58 reads +0.42. The alias schedule
       reaches the locking pair on the fourth attempt, but stage 0 and four attempts of 7,000
       vectors take 31,072 vectors against the 25,000 of a record. An ambiguous read was moreover
       loaded as zero skew, so the nearer candidate was never tried.
     - Acquisition target missed by construction
     - Stage 0 loads the nearer candidate on the first attempt, never zero. The specification
       states the attempt budget, the stage limits that fit it and the combinations outside it.
       The records keep longer limits, because within the budget blind adaptation at an interval
       of 88 does not acquire the accuracy records, so the budget is not met at their settings.
     - cal_schedule and cal_nearer, both builds, the budget tests of ``test_acq.py`` (the
       records' settings an expected failure)
   * - 40
     - At K = 8 the first stage adapting on 16 filters of 15 taps adds 240 real increments per
       interval to the butterfly's 88, more than the retire path takes.
     - Coefficients no longer bit-exact
     - Not built. The engine still refuses the short delay while the first stage adapts.
     - acq_blind_short, both builds (the refusal at commit)
   * - 41
     - Without the walk, a record that keeps or loads coefficients starts on another half-sample
       grid than the one they were adapted on.
     - Kept and loaded coefficients unusable
     - Not built. HOLD (BLK_TIMING_TARGET, reset 1) holds the target at the handover. With HOLD
       clear the target walks to TARGET after the same pull-in, which kept and loaded coefficients
       need until the stored tone reference is built.
     - None yet
   * - 42
     - A provisional rate applied in the middle of a pull-in block reads about half the rate and
       loads the integrator short, so the timing passes half a symbol.
     - Count invariant broken at the ends of the range
     - With the loop closed at vector 0, the provisional rate comes from the lag product of
       sub-blocks a = ceil(g / 2) and 0 and acts from vector v_p = (a + 1) * 2**u + 64, after the
       last sub-block it reads.
       The residual rate comes only from sub-blocks that start at or after v_p, the reference
       and the handover prediction follow the two rates piecewise, and the record starts half
       a symbol in. The specification states v_p, the drift and the shortest record for which the
       count holds. The residual reads up to 35 ppm off at the ends of the range, which the loop
       takes out after the handover.
     - pull_count and pull_short (count within one on short records at +172 to +220 ppm), both
       builds; pull_range_held (rate within 25 ppm), both builds, a known failure; the timing
       detector and resampler unit testbenches
   * - 43
     - A forced CMA record with the guard armed takes an initializing commit with host coefficients
       on vector 128. The guarded update of vector 87 writes filters 2 and 3 at vector 183 from
       mirror registers that the commit had cleared and that were never captured.
     - Wrong coefficients for the rest of the record
     - The mirror capture of an update older than an initializing commit is voided only where its
       increments are (a commit of the automatic mode). Assertions fire on a guard write whose
       mirror was not captured, in the long and the short loop.
     - commit_guard_mirror, both builds; ``guard_commit`` of ``make test-adapt``
   * - 44
     - An automatic initializing commit reaches the MIMO or butterfly input in the clock of an
       update strobe. The update takes the commit registers of the clock before, so its restart
       load or its increments and guard write are applied over the commit's coefficients.
     - Wrong coefficients after a commit
     - A commit at a filter input in the clock of the strobe counts as passed, in the long loop,
       the short loop's slot voiding, its sequencer and the short updates' decisions.
     - commit_strobe_restart and commit_strobe_update (memory build); ``commit_strobe`` of ``make
       test-adapt``
   * - 45
     - With frequency blocks of 16 vectors, the flush vectors of a record leave the phase search
       after the next record's first block end is queued, and pop it.
     - Wrong tracking steps, assertion in longer records
     - Block ends and controller events carry their record, and only a vector of the same record
       pops them.
     - foe_short_blocks, both builds; ``records`` and ``events`` of ``make test-foe``
   * - 46
     - A soft reset with both PRBS checkers locked clears the valid bit of the decision unit's
       reference word but loads its aided and level fields, and ``ref_aided_lock_a`` fires.
     - Assertion on legal input
     - Every field of the output register is cleared with ``clear_i``.
     - srst_aided, both builds
   * - 47
     - BLOCK_LOG2 is written in the clock in which a commit marker is placed, and
       ``rs_commit_block`` compares the placed marker with the value of the next clock.
     - False failure in simulation
     - The assertion compares with the block size that placed the marker.
     - commit_block_write, both builds
   * - 48
     - With SUB_LOG2 15 the stride between sub-block centres is formed from a 4-bit sum that wraps
       to 0, so the reference takes r in place of r * 2**16.
     - Wrong timing reference, 1 to 2 LSB on symbols
     - The shift amount is formed in 5 bits.
     - The turning record with sub-blocks of 2**15 vectors of ``make test-resampler`` (timing
       detector)
   * - 49
     - A record with HOLD clear corrects nothing before vector h + 32, and only the walk of its
       target at 2**-q turn per vector takes the drift back out, so records shorter than about
       53,000 symbols at +220 ppm end more than one symbol over. A held record whose provisional
       rate is far off passes half a symbol by the handover and keeps that timing.
     - Count invariant broken on records that keep or load coefficients, and on some held records
     - Every record closed at vector 0 starts half a symbol in and runs the pull-in with the
       provisional rate. HOLD only selects the target, held or walked to TARGET. A held target
       beyond three eighths of a turn walks back to that limit.
     - pull_count_walk, both builds; the held record beyond the limit of ``make test-resampler``
       (timing detector)
   * - 50
     - ``foe_est_atan_aligned`` compares the arctangent's valid with the normalized valid of 7
       clocks before, although a clear in between empties the arctangent.
     - Assertion on legal input after a soft reset
     - The assertion allows for a clear within the arctangent's latency. The other assertions
       that compare a signal across a pipeline that a clear empties were read and need no change.
     - ``clears`` of ``make test-foe``
   * - 51
     - A record that starts within about 40 clocks of the previous record's pull-in end lets the
       lag, rate and turn passes of that pull-in go on under the new record's settings, and a
       turn pass then reads past the last of the 12 entries of the sub-block store.
     - Assertions on legal input (``pull_pass_one``, ``pull_turn_index``), an unknown ``phase_o``
       for 4 clocks
     - Not mended. The passes of a record should end at the next record's start.
     - ``test-ted-follow`` of the resampler's unit testbenches, a known failure, on records that
       end 3 to 25 vectors after their pull-in
   * - 52
     - With HOLD clear the walk ends on TARGET itself, so a target near 0 or a whole symbol leaves
       no margin for the errors of the tracking phase. The reference, the sub-block sums turned
       back to vector 0 by the pull-in rate, carries the rate's error times each sub-block's
       distance from vector 0, and put the end of the walk up to 0.09 symbol beyond TARGET at 140
       ppm on the side of the offset. At 232 ppm or more a walk against the offset outruns what
       the clamp leaves the loop, and the timing slips a whole symbol.
     - Count invariant broken with HOLD clear and TARGET near either end of the symbol
     - TARGET acts from 0x4000 to 0xC000, a quarter of a symbol from either end, and the walk
       waits while the loop lags it by an eighth of a turn. A reference from sub-block 0 alone,
       which carries little of the rate's error, was tried and dropped, because it slipped a
       whole symbol on 2 of 200 acquisition draws.
     - pull_count_ends, both builds; the target and wait records of ``make test-resampler``
       (timing detector); ``make count-study``
