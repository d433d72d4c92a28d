Reference model and channel generator
=====================================

The reference model is a bit-exact transaction model of the datapath, written in Python with
NumPy from the interface specification alone. It takes the bytes of a record, the register
settings and the vector indices at which commits took effect, and it returns what every unit
emits, the result regions, the output stream beats and the counters. A channel generator makes
the records. Both live in ``dv/model`` and run from the repository root with ``python3``.

Structure
---------

Each unit has its own module, and ``vn_model.py`` chains them. A record passes through every unit
in turn, and each unit returns the complete vector stream of the record at its output, lead-in
and flush slots included, in the order the hardware emits them.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Module
     - Content
   * - ``vn_fixed.py``
     - Rounding, saturation and wrap helpers on integer arrays.
   * - ``vn_vectors.py``
     - The vector stream of one record (sideband and payload arrays) and the framing of a unit
       with look-ahead.
   * - ``vn_ingest.py``
     - Unpacking, deskew, DC removal and gain normalization, group by group in sample time.
   * - ``vn_aaf.py``
     - The anti-alias filter at the end of ingest: coefficient sets, the filter with its 13-bit
       output and the split of its output into groups, flush group included.
   * - ``vn_resampler.py``
     - Sample positions, the cubic interpolator with its 13-bit output, vector sideband, flush
       vectors, retired counts, the timing detector, loop filter and step of the closed loop, and
       the arctangent that the frequency estimator shares.
   * - ``vn_mimo.py``, ``vn_butterfly.py``
     - Coefficient registers, tap masks and the two filters, computed up to a requested vector
       with the updates and guard writes given for each output vector.
   * - ``vn_adapt.py``
     - The adaptation engine: errors, interval sums, increments, modes, the short blind loop,
       guard, determinant monitor and the readout copy of a snapshot.
   * - ``vn_cal.py``
     - Stage 0 of the engine: the tone read, the fractional-delay table, the first-stage image,
       the imbalance nudges and the stored results, whose loads are placed on the MIMO run before
       it computes their vector.
   * - ``vn_foe.py``, ``vn_bps.py``
     - Frequency derotation with the fourth-power estimator of the closed loop, and blind phase
       search with unwrap and slip flags.
   * - ``vn_decide.py``
     - Slicer, Gray demapper, the 16-hypothesis PRBS checker and the 48-bit counters.
   * - ``vn_stats.py``
     - The statistics unit: accumulators, histograms, snapshot with its triggers, and the lock,
       loss and slip events, kept across records like the checker counters.
   * - ``vn_model.py``
     - ``Record``, ``Model`` and ``RecordResult`` (result regions and stream beats).
   * - ``vn_channel.py``, ``vn_prbs.py``, ``vn_const.py``
     - Channel generator, PRBS sequences and the Gray constellations.
   * - ``vn_config.py``, ``vn_pack.py``
     - Settings with the package's field names and their register words, and the bit layout of
       the package's vector structs.
   * - ``vn_case.py``
     - Case files: generation of records and setup, and the comparison of simulation outputs.
   * - ``vn_twin.py``
     - The double-precision twin and the output SNR of the model and the twin for one record.
   * - ``vn_twin_chain.py``
     - The twin of the whole chain with adaptation in a forced mode, the timing loop and the coarse
       frequency estimate, and commits, checked against the model.
   * - ``vn_twin_acq.py``, ``vn_twin_timing.py``, ``vn_twin_cal.py``
     - The staged acquisition of the twin (the reference of the accuracy runs), its timing
       pull-in, and its first-stage calibration in double precision, whose fractional-delay fit
       the table generator and ``vn_cal.py`` share.
   * - ``vn_snr.py``
     - Output SNR against the transmitted symbols, after finding the polarization, the delay and
       one complex gain.
   * - ``vn_targets.py``
     - The accuracy and acquisition runs: case generation, simulation, model check, lock point
       and SNR.
   * - ``noise_budget.py``
     - The fixed-point noise budget: every unit against its unrounded form on the same input, and
       each unit's loss against its share of the accuracy target.

State that outlives a record (the coefficient registers, the frequency NCO, the checker counters)
is held in the unit objects of one ``Model``, so records are run in the order the hardware ran
them, starting from hardware reset. ``Model.clear()`` stands for a soft reset. Each loop applies
its update at the vector index that the specification gives, inside the unit that owns the
state. Because a correction derived from vector n takes effect D vectors later, a unit with a loop
processes D vectors at a time with NumPy and updates its state between the blocks, as the
resampler does in blocks of 32 vectors, with the positions of a block fixed by the corrections of
the block before it. The frequency unit runs vector by vector on its block sums and keeps its
vector count, its pending block results, its epoch and its settings copy from one call to the
next, so it gives the same result whether a record passes in one call or in several in order. Its ``freq`` output holds the
frequency word of every vector.

The adaptation engine crosses units, so ``Model.run`` does not pass a record through the two
filters in one call. Each filter returns a run object that computes its output vectors up to a
requested index and takes events for later vectors: ``("inc", values)`` adds increments to the
registers of the active taps with saturation, after any load at that vector, and ``("wr",
values)`` is the guard write of ``h_yx`` and ``h_yy``. The chain advances both filters to the
horizon that the engine allows, hands it the new butterfly outputs and repeats. Because an update
from the interval that ends at vector m lands at vector m + 96, the horizon is the first vector
whose error the engine has not yet formed, plus 96. In decision-directed mode the engine also
needs the phase search output. The chain copies the frequency unit at the record start and extends
that copy and the phase search with the butterfly outputs added since the engine last asked,
because neither output depends on a later vector. With every mode frozen the horizon is the end
of the record and the filters run as before. ``RecordResult.events`` holds the events each filter
took and ``RecordResult.coef_log`` the registers after every change, from which
``vn_adapt.snapshot`` gives the readout copy of any vector. ``RecordResult.adapt`` holds what the
host reads after the record.

A record of one million symbols at 2 samples per symbol with 8-bit samples takes about 22 seconds
in the model and 1.2 GB of memory, and about 6 seconds in the generator. With both loops closed
the model takes about 3 seconds longer for every 10,000 vectors. With DC removal or gain
normalization on, the ingest loops run group by group and add about 20 seconds. The model's own
tests run under ``make test-model`` (``python3 -m unittest discover -s dv/model -p 'test_*.py'``)
in about two minutes.

The anti-alias filter is part of ingest in the model as in the hardware, so ``grp`` output groups
are the filter's groups. ``vn_ingest.process`` takes ``antialias=False`` to leave the filter out,
which the hardware cannot do and which serves only the measurement below.

Front-end noise measurement
---------------------------

``test_alias.py`` runs a 64-QAM record at 8 samples per symbol (root-raised-cosine pulse with
roll-off 0.2, 8,192 symbols) with receiver noise that is white across the ADC band and sets an SNR
of 24 dB in the signal band. The record passes ingest with its filter and the resampler, once with
noise and once without. The noise is the difference between the two outputs, and the in-band SNR
is the signal power over the noise power within a band as wide as the symbol rate, which is how
the channel defines its SNR. It must lie within 1 dB of 24 dB for each polarization. A second test
checks that without the filter the noise folds by 6.02 dB, within 0.5 dB. The environment
variable ``VN_AAF_BYPASS=1`` runs the first test on a front end without the filter, where it
fails. With the filter the measurement gives 24.0 dB and 24.1 dB (X and Y), and without it 18.0 dB
and 18.1 dB.

Double-precision twin
---------------------

The twin (``vn_twin.Twin``) runs the same algorithms as the model on the same record bytes, in
double precision and without any rounding, truncation or saturation. Unpacking and deskew are
exact in both. The ingest loops keep their states in sample units, the anti-alias filter output is
not rounded, the interpolator uses the exact fraction of each position, the filters use the coefficient registers as real numbers rather than
their 16-bit multiplier values, the frequency unit turns by the exact NCO phase, and the phase
search uses the unquantized squared distance. Test phases, window, argmin, unwrap and the delays
of the loops are those of the specification. The twin returns the phase search output of the
data symbols of each polarization, in the units of the model's 16-bit symbols.

``vn_twin.output_snr(channel, rec, blk, coef_init, host_coef)`` generates one record, runs it
through a fresh model and a fresh twin, and returns the output SNR of each per polarization. The
SNR is data-aided. The output symbols are compared with the symbols the generator sent, after the
complex gain that fits them best, and the first and last 64 symbols are left out. Its test runs a
16-QAM record at 18 dB with center taps and prints both figures. There the noise of the whole band
at 2 samples per symbol reaches the symbols, and both figures must lie within 0.3 dB of 18 dB less
3.01 dB.

With the timing loop closed the twin runs the pull-in and tracking of ``vn_twin_timing.py`` on
unrounded tones and moves real positions. With the coarse frequency estimate it sums the fourth
powers of the kept pairs at one fixed scale, unrounded, and corrects a real frequency with the delay
and the ring limits of the specification. With adaptation the twin runs the model's filter runs and
engine on real numbers: no rounding or saturation in the errors, the center-tap mapping, the
increments or the registers, the determinant taken exactly, and the decision error turned back by
the exact phase of its derotation and phase search. Commits within a record are followed as in the
model, except commits that load coefficients or change the timing loop or the phase search, which
the twin refuses. ``test_adapt.py`` runs two QPSK records at 20 dB from center taps over 16,000
symbols and requires the output SNR of the model over the second half to lie within 0.3 dB of the
twin's.

.. list-table:: Output SNR after adaptation, X / Y, in dB
   :header-rows: 1
   :widths: 52 24 24

   * - Record
     - Model
     - Twin
   * - CMA throughout
     - 16.57 / 16.42
     - 16.56 / 16.42
   * - CMA for 15 updates, then DD, with a linewidth of 1e-5 and a frequency offset of 0.0005 of
       the symbol rate removed by ``foe_freq``
     - 15.99 / 15.98
     - 15.99 / 15.99

Phase-search quantization
~~~~~~~~~~~~~~~~~~~~~~~~~

``test_bps_quant.py`` measures what the distance quantizer of the phase search costs. It runs one
record of 8,192 symbols per format through the model and the twin, with center taps, open loops,
a carrier phase of 3 degrees and a linewidth of 100 kHz at 64 GBd, and fails when the model's
output SNR lies 0.1 dB or more below the twin's in either polarization.

.. list-table:: Output SNR of model and twin, X / Y, in dB
   :header-rows: 1
   :widths: 22 10 34 34

   * - Channel
     - B
     - Model
     - Twin
   * - QPSK, 24 dB
     - 32
     - 20.95 / 20.90
     - 20.95 / 20.91
   * - QPSK, 24 dB
     - 64
     - 21.02 / 20.98
     - 21.05 / 21.01
   * - 16-QAM, 18 dB
     - 32
     - 15.04 / 14.99
     - 15.04 / 14.99
   * - 16-QAM, 18 dB
     - 64
     - 15.06 / 15.00
     - 15.06 / 15.01
   * - 64-QAM, 24 dB
     - 32
     - 20.96 / 20.85
     - 20.97 / 20.85
   * - 64-QAM, 24 dB
     - 64
     - 21.05 / 20.93
     - 21.06 / 20.93

The same file checks that without noise, at 64 test phases, the estimate lies within one test
phase (1.41 degrees) of a carrier phase of 1 to 5 degrees either way, for QPSK and 16-QAM. The
nearest test phase does not always win, because the rotated symbol r is an integer at 32 per
level unit, which is about 1.3 degrees at the QPSK radius.

``test_bps_limit.py`` checks the limit of the error parts on 64-QAM, whose symbols beyond the outer
levels carry most of the phase information. Its records run through the model up to the frequency
unit with the word held at 0, so a residual frequency reaches the phase search, and the model's
search is compared with the unquantized search of the twin on the same symbols. Slips are counted
against the channel's carrier as changes of the nearest quarter turn of the tracking error,
averaged over blocks of 32 symbols.

* A marginal eye (17 dB over the band, 14 dB at the symbol, checked to within 0.5 dB) with 2e-3
  turn per symbol, 64 test phases and a window of 33, three records. The model's estimates may lie
  more than one test index from the unquantized ones (modulo a quarter turn) at most 1.5 times as
  often as the unquantized search's own estimates move when its input carries two uniform errors
  of plus or minus 1/64 of the level unit per part, the size of the model's roundings of v and r.
  The model may slip at most 1.25 times as often as the unquantized search, plus 2.
* A residual frequency of 1.5e-3 and 2e-3 turn per symbol at 25 dB over the band (22 dB at the
  symbol) with the default search, four records each. Wherever the unquantized search holds
  without a slip, and that must be in 12 of the 16 polarizations at least, the model must not
  slip.

.. list-table:: Marginal eye, both polarizations of three records
   :header-rows: 1
   :widths: 40 20 20 20

   * - Error parts limited to
     - Estimates apart
     - Slips
     - Unquantized slips
   * - 127
     - 0.032
     - 92
     - 94
   * - 31
     - 0.487
     - 389
     - 94

The unquantized estimates move by more than one test index in 0.029 of the symbols with the
rounding errors added. With the limit at 31 the drift records slip in 13 of the 16
polarizations, including 12 of the 15 that the unquantized search holds.

Loops
~~~~~

``test_loops.py`` checks the two loops of the model against their specification and against the
channel. The arctangent must stay within 8 LSB of the exact angle at full scale. With every set
open the vector-time path of the resampler must give the open-loop record bit for bit, and the
first 32 vectors must run at the record's step. With the timing loop closed the number of symbol
times must lie within one of the samples divided by the channel's own oversampling ratio, at
offsets near both ends of the range that the clamp sets (plus or minus 244 ppm at 2 samples per
symbol with the largest clamp), while the open loop misses by more than one. At 1.25 and 8
samples per symbol the step can only move away from the end of the ratio range, so those records
take an offset in that direction. Through half a symbol of DGD, polarization rotations, 0.4 symbol
of skew on one tributary and a start 0.3 symbol off, the loop must settle. Over the second half of
each record of ``loop_dgd.json`` the step must lie within 25 ppm of the offset and the mean timing
error within 0.02 sample. A commit that closes the loop or raises the clamp must leave the step at
or above ``S_min`` of the record start.

The frequency unit must hold its word in the open mode and apply the coarse word of a block 48
vectors after the block's last vector. It must read an offset past one eighth of a turn against a
start word near it, drop the result of a block that a reload overtakes, step by the expected
amount in fine tracking, and start a timed-out attempt near the edge of the range from the alias
a quarter turn away. Over 3,000 vectors the coarse estimate must lie within 5e-4 turn per symbol
of the offset, for QPSK at 14 dB at plus and minus 0.115 of the symbol rate and for 16-QAM at
18 dB and 64-QAM at 24 dB at 2 GHz at 64 GBd.

Against the twin, with center taps and 8,192 symbols of which the first 4,000 are left out, the
test requires the model to lose less than 0.3 dB with the timing loop tracking 100 ppm (QPSK at
14 dB) and -100 ppm (16-QAM at 18 dB), and with the coarse estimate started from a word at the
offset of 2 GHz at 64 GBd (QPSK, 16-QAM and 64-QAM). The model falls short by more than that,
and the test is marked as an expected failure until the cause is found.

Channel generator
-----------------

``vn_channel.generate(settings)`` returns the ADC codes of the four tributaries and what was sent.
The transmitter takes the PRBS of each polarization in stream order, maps it to Gray-coded QPSK,
16-QAM or 64-QAM with the bit order of the decision unit, and shapes it with a raised-cosine or
root-raised-cosine pulse. The channel then applies, in this order, a polarization rotation,
differential group delay between the principal states, a second rotation, a frequency offset with
Wiener phase noise, receiver IQ phase and gain imbalance, per-tributary skew, additive white
noise, DC offsets and ADC quantization. The sample instants follow the oversampling ratio and the
sample-clock offset. Every random draw comes from one seeded generator, so a setting and a seed
give the same record on every machine.

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Setting
     - Default
     - Meaning
   * - ``modulation``
     - ``qpsk``
     - ``qpsk``, ``qam16`` or ``qam64``.
   * - ``symbols``
     - 4096
     - Symbols per polarization.
   * - ``sps``
     - 2.0
     - Samples per symbol, 1.25 to 8.
   * - ``pulse``, ``rolloff``, ``span``
     - ``rrc``, 0.1, 32
     - Pulse shape, roll-off and length in symbols. ``rc`` has no intersymbol interference at
       the symbol instants, and ``line`` joins the symbols by straight lines and takes no roll-off.
   * - ``samples``
     - none
     - Samples kept from the start of the record, at most the ``floor(symbols * sps * (1 + ppm *
       1e-6))`` that the channel gives. None keeps them all.
   * - ``prbs_x``, ``prbs_y``
     - ``prbs15``
     - Polynomial of each polarization. ``prbs_seed_x`` and ``prbs_seed_y`` fix the start state
       (bit k of the value is stream bit k), which is drawn from the seed otherwise. A start
       state of 0 is accepted and gives the all-zero sequence, so that polarization sends one
       constellation point throughout.
   * - ``hypothesis``
     - 0
     - Ambiguity of the checker (0 to 15) under which the transmitted PRBS is recovered. The
       inverse of that hypothesis is applied to the launched symbols.
   * - ``timing_offset``
     - 0
     - Time of the first sample, in symbols. At 0 the first sample is the first symbol's centre.
   * - ``skew``
     - 0, 0, 0, 0
     - Sampling time offset per tributary in symbols. A positive value samples the tributary
       later, so its signal leads. A case may give ``lag_samples`` instead (see below).
   * - ``iq_gain_db``, ``iq_phase_deg``
     - 0, 0
     - Gain ratio of I to Q and the phase error of Q, per polarization.
   * - ``pol_theta``, ``pol_phi``, ``pol_theta_out``, ``pol_phi_out``
     - 0
     - Jones rotations before and after the differential group delay.
   * - ``dgd``
     - 0
     - Differential group delay in symbols.
   * - ``freq_offset``, ``phase``
     - 0, 0
     - Carrier offset in cycles per symbol and the starting phase in radians.
   * - ``linewidth``
     - 0
     - Combined laser linewidth times the symbol period.
   * - ``snr_db``
     - none
     - Es/N0 per polarization in dB, none for no noise.
   * - ``dc_offset``
     - 0, 0, 0, 0
     - DC offset per tributary as a fraction of the ADC full scale.
   * - ``adc_bits``, ``pack``
     - 8, 8
     - Significant bits (6 to 10) and container width (8 or 16).
   * - ``adc_rms``
     - none
     - Signal level as RMS fraction of full scale. When none, the level is set so that the
       constellation unit lands on half the level unit A in 12-bit samples, which the first stage
       doubles to A.
   * - ``ppm``
     - 0
     - Sample-clock offset in parts per million (positive samples faster).
   * - ``seed``
     - 1
     - Seed of the noise, phase noise and PRBS start states.

Case files
----------

A case file in ``dv/tests/cases`` describes a run of records. It is JSON with a ``description``,
a ``seed``, optional ``defaults`` and a list of ``records``. Each record entry is merged over the
defaults one level deep and can hold the following keys.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Key
     - Content
   * - ``channel``
     - Generator settings as above. The record seed defaults to ``1000 * seed + index``.
   * - ``rec``
     - Record-class settings by package field name (``deskew``, ``dc_*``, ``gain_*``, and so on).
       ``ratio``, ``modulation``, ``prbs_x``, ``prbs_y``, ``adc_bits`` and ``pack`` follow the
       channel unless given.
   * - ``blk``
     - Block-class settings by package field name, over the register reset values. ``phases``
       gives the number of test phases (8 to 64) in place of the ``bps_phases`` code.
   * - ``coef_init``
     - ``keep``, ``center`` or ``host``.
   * - ``host_coef``
     - Coefficient window contents: ``mimo`` is ``identity``, ``zero`` or a 16 x 15 list,
       ``bfly`` is ``center``, ``rrc`` (matched filter on h_xx and h_yy) or a 4 x 31 list of
       real and imaginary pairs, and ``outer`` adds random taps of at most that magnitude, drawn
       from ``seed``, everywhere except on the main taps. ``gain`` scales the named butterfly
       taps (1 by default).
   * - ``commits``
     - Commits during the record, in order. Each has ``blk`` (changes over the record's set),
       ``coef_load``, an optional ``host_coef`` written before the commit, and ``block_log2``.
       A commit with ``rejected`` set must be refused. Its ``blk`` changes the set of the commit
       before it (or the record's), the model never sees it, and the case is refused when that
       set is in range.
   * - ``lag_samples``
     - Lag of each tributary in samples, converted to the generator's skew.
   * - ``repeat``
     - Number of copies of the entry, each with its own seed.
   * - ``irq_on_done``
     - Descriptor flag, 1 by default.
   * - ``expect_acq``
     - What the record must reach in the model for its test to cover its point (see below).
   * - ``expect_bps``
     - What the model's phase search must show on the record (see below).

Three top-level keys serve the adaptation tests. ``coef_log`` asks for the coefficient monitors'
logs, ``adapt_status`` for the adaptation registers after every record, and ``coef_readout``
lists the records whose snapshot must have been read. ``host_coef`` also takes ``bfly`` as
``both_x``, which puts 1.0 on tap 15 of ``h_xx`` and ``h_yx``, so both butterfly outputs start on
the X input.

Two further top-level keys fix readouts of every record independently of the model.
``expect_status`` maps a line of the testbench's status file (``ber_x_lock``, for example) to
the exact value it must hold, and ``expect_status_min`` to a least value. A line that the
testbench did not write is a mismatch.

The record key ``expect_acq`` holds the point of an acquisition test against the model's own run
of the record, so that a case whose settings no longer reach it fails rather than passing on
bit-exactness alone. It can hold the following items.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Item
     - Requirement
   * - ``stages``
     - The model's stage history as pairs of stage and attempt, from the record start, exactly.
   * - ``acquired``, ``acq_failed``
     - ACQUIRED and ACQ_FAILED of the model after the record.
   * - ``aided_changes_min``
     - Least number of changes of the data-aided flag of X and of Y during the record.
   * - ``commit_stages``
     - For each commit of the record, the stages allowed just before its reported vector.
   * - ``voided``
     - The decisions that initializing commits dropped, as triples of w, stage and attempt,
       exactly.
   * - ``guard_writes``
     - The vectors at which the model's guard writes of the record take effect, exactly.

The record key ``expect_bps`` holds a phase-search test to its point in the same way. It applies
to a record without commits whose frequency word is held (``foe_mode`` 0). The phase removed from
each data symbol, the model's phase-search phase plus the NCO phase of ``foe_freq``, is compared
with the channel's carrier, and a slip is a change of the quarter turn nearest to the error,
averaged over blocks of 32 symbols. ``slips_most`` (0 by default) bounds the slips of either
polarization. ``beyond_least`` is the least number of the model's phase-search output symbols,
over both polarizations, with a part beyond the outer level by more than one level unit (beyond
8 A for 64-QAM), that is with an error part beyond 32 at the chosen test phase.

Every record starts with the block-class set of its entry, committed while the block is idle.
Commits inside a record set ``coef_load`` as given, and the record-start set always has it clear.
The coefficient windows keep their last write and are written before a record or a commit whose
entry gives ``host_coef``. A case whose settings a push or a commit would
reject is refused when it is read, except for a commit marked ``rejected``.

Generated files
~~~~~~~~~~~~~~~

``python3 dv/model/vn_case.py gen --case CASE --out DIR`` writes the following into DIR.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - File
     - Content
   * - ``record_K.hex``
     - Record K, one 64-byte beat a line as 128 hex digits, most significant byte first, so byte 0
       of the beat is the last two digits. The last beat is padded with zero bytes.
   * - ``record_K.bin``
     - The same bytes as a binary file, record length exactly.
   * - ``setup.json``
     - Per record: index, file, length in bytes, beats, the three region addresses, the register
       writes before the record (``shadow_writes``), the descriptor writes (``desc_writes``), the
       writes of each mid-record commit, the expected vector and symbol counts when the record
       has no commit, and the settings by field name. ``gen --no-expect`` leaves the expected
       counts out and does not run the model.
   * - ``setup.txt``
     - The same sequence as one command a line, listed below.

.. list-table:: Commands of ``setup.txt``
   :header-rows: 1
   :widths: 36 64

   * - Command
     - Action of the testbench
   * - ``record K FILE LENGTH SRC SYM DEC``
     - Start record K. Load FILE at SRC (memory build) or queue it as one packet (stream build).
   * - ``write ADDR DATA``
     - AXI4-Lite write with all strobes, expecting OKAY.
   * - ``commit``
     - Write CTRL with COMMIT set and wait until STATUS.COMMIT_BUSY is clear. After
       ``wait_running`` the commit lands inside the record, and the testbench then reads
       COMMIT_VIDX and reports it.
   * - ``commit_reject CAUSES``
     - Write CTRL with COMMIT set and wait until STATUS.COMMIT_BUSY is clear. INT_STATUS must show
       COMMIT_REJECT and not COMMIT_DONE, and bits 16:8 of COMMIT_STATUS must equal CAUSES, which
       the model's commit check gives.
   * - ``wait_running``
     - Wait until STATUS.RUNNING is set.
   * - ``wait_done``
     - Wait until the record has completed, then write the result files of record K.

The region addresses are ``0x01_0000_0000``, ``0x02_0000_0000`` and ``0x03_0000_0000`` plus
``K * 0x0100_0000`` for the source, symbol and decision regions.

Simulation outputs
~~~~~~~~~~~~~~~~~~

``python3 dv/model/vn_case.py check --case CASE --dir DIR [--build mem|stream] [--monitors
LIST]`` reads the files below from DIR, runs the model over every record in order and prints one
line for each mismatch as record, region, offset, expected and seen. It exits with 1 on any
mismatch or missing file and when no record could be compared. A missing status file ends the
comparison. A commit vector index that is not a multiple of its block length is a mismatch, and an
index of 0xFFFFFFFF (the commit was applied after the record) removes that commit from the
record. The number of symbol times that the block wrote or sent must lie within one of the
samples that entered ingest divided by the oversampling ratio. That ratio is the record's ratio
register, or, when the record's start set or one of its commits closes the timing loop, the
channel's own ratio (``sps`` times one plus ``ppm`` in millionths).

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - File
     - Content
   * - ``result_K_status.txt``
     - One ``NAME VALUE`` pair a line, decimal or with a ``0x`` prefix. ``commit_vidx`` appears
       once for every commit of the record, in order, as read from COMMIT_VIDX. The optional
       ``input_bytes`` gives the bytes that entered ingest when the input was cut short, and
       ``input_error`` is 1 when it ended with an error beat. ``ber_x_NAME`` and ``ber_y_NAME``
       for NAME in ``lock``, ``hypothesis``, ``bits``, ``errors``, ``sync``, ``loss`` and
       ``slips`` are the counters read after the record (48-bit values whole). ``dc_est0``,
       ``dc_est1``, ``gain_est0`` and ``gain_est1`` are the estimate registers. A missing name is
       not compared.
   * - ``result_K_sym.hex``, ``result_K_dec.hex``
     - Memory build. The region from its first byte, two hex digits a byte in address order,
       any number of bytes a line (32 is usual), ``xx`` for a byte that was never written. Bytes
       past the expected length must be absent or ``xx``.
   * - ``result_K_stream.hex``
     - Stream build. One output beat a line: TLAST, TUSER, TKEEP and TDATA in hex, separated by
       spaces, each most significant digit first. TDATA bytes with a clear TKEEP bit are not
       compared.
   * - ``result_K_loops.txt``
     - Optional, in the format of the status file: ``timing_step``, ``timing_integ`` and
       ``foe_est`` as read from TIMING_STEP, TIMING_INTEG and FOE_EST after the record. They are
       compared with the step of the record's last data vector, the integrator after its latest
       update and the frequency word of the last vector through the frequency unit.
   * - ``result_K_adapt.txt``
     - In the format of the status file: ``adapt_snap_vidx`` and the readout words
       ``mimo_rd_F_T`` and ``bfly_rd_F_T`` of a snapshot requested while the record ran, then
       ``adapt_status``, ``adapt_updates``, ``adapt_det`` and ``int_guard`` (interrupt bit 23)
       after it. ADAPT_STATUS bits 5:0 are compared with the mode, guard and singular state of
       the model, and the readout words with the upper 16 bits of the model's registers at the
       reported vector. Bits 19:8 are compared with the controller's state when the model has
       one. The acquisition tests write ``int_acq_fail`` (interrupt bit 24),
       ``adapt_stage_vidx``, ``adapt_measure`` and ``foe_coarse`` after the record, which must
       equal the model's, and the pairs ``seen_vidx`` and ``seen_status`` sampled from
       ADAPT_STAGE_VIDX and ADAPT_STATUS while the record ran, each change once. Every sampled
       pair of index, stage and attempt must be a change of the model's history, in its order,
       after any leading samples that still show the state of the record before or the reset
       state, and the sampled AIDED_X and AIDED_Y must follow the model's data-aided flags in
       order.
   * - ``mon_coef_UNIT.txt``
     - Coefficient monitor of ``mimo`` or ``bfly``: one line for each update or guard write the
       filter accepts, as kind (``inc`` or ``wr``), record, output vector, a lead-in flag and the
       port value in hex. The comparison with the model leaves out increments of zero and the
       increments of filters 2 and 3 in a vector with a guard write, which the write replaces.
   * - ``result_K_stats.txt``
     - Statistics after record K, one ``NAME VALUE`` pair a line: ``stats_x_count``,
       ``stats_x_sig_pow``, ``stats_x_err_pow`` and the same for ``y``, ``stats_status``,
       ``stats_snap_vidx``, ``int_stats`` (INT_STATUS bits 22:16 set during the record),
       ``hist_refused`` and ``snap_refused`` (a window read answered SLVERR), and
       ``snap_trigger_before`` (CTRL.SNAP_TRIGGER was written before the record started, which
       the model then applies). When the file is present, every value must match the model.
   * - ``result_K_hist.hex``, ``result_K_snap.hex``
     - The HIST and SNAP windows after record K, one 32-bit word a line in window order. The
       snapshot file is absent when a capture was running, and the bins of each polarization
       must add up to the symbols of the records whose settings counted.
   * - ``mon_UNIT.hex``
     - Bound monitor of one unit output for the whole run: every clock with a valid output, the
       whole packed struct printed as hex (``%h``). UNIT is ``grp`` (``vn_grp_t``), ``rs``
       (``vn_vec_rs_t``), ``mimo`` (``vn_vec_mimo_t``), ``bfly`` and ``foe`` (``vn_vec_ceq_t``),
       ``bps`` (``vn_vec_bps_t``), ``dec`` (``vn_vec_out_t``), or ``outq`` for the entries popped
       from the output queue (``vn_outq_entry_t``). Each record contributes its groups (one for
       each popped beat and the filter's flush group), every one of its vectors (data vectors
       plus 11) or its entries, in order.

The monitors listed with ``--monitors`` must be present. For ``grp`` and ``outq`` every entry is
compared. For the vector monitors the total number of entries must equal the model's (every unit
emits one vector for each vector it receives), and then only the data vectors are compared, every
field of every struct. A data vector is an entry with ``leadin`` and ``flush`` clear, and the data
vectors of a record run from the one with ``sor`` to the next record's. Lead-in and flush slots are
counted but not compared, because the specification does not say what the phase search emits for a
lead-in slot that arrives ahead of a record, and those slots reach no result.

Points settled against the specification
----------------------------------------

The following points are not obvious from the unit sections alone. The model handles them as
listed.

* The phase search passes a lead-in slot that arrives ahead of the ``sor`` vector straight to its
  output, as the equalizer units do, so its output for a record has 11 lead-in slots, the data
  vectors and no flush slots. The specification is silent on this, and the monitor comparison
  skips every lead-in and flush slot, so the choice does not affect a check.
* The decision unit's lock flag on a lead-in or flush slot is the lock state at the time the slot
  passes, as the specification states. The slots ahead of a record therefore carry the lock state
  left by the previous record, and 0 after hardware reset or a soft reset.
* The reset value of the coefficient windows is not specified. The first record or commit of a
  case that loads host coefficients from windows that no earlier entry has written gets a write
  of the whole windows (all zero) in its setup, so the reset value never reaches a result.
* ADAPT_STATUS.MODE follows every data vector that contributes a symbol, also in mode frozen,
  where it reads 0. The specification says "whose error was formed", and the error of a frozen
  vector is formed as zero.
* A short update is passed over by the controller when the latest decision that no
  initializing commit at or before its vector m has voided takes effect after m. A commit that
  lies after m voids that decision only when the record reaches it, so the update at m is still
  passed over.
* The step count of a short update (the number of earlier updates since the latest record start,
  initializing commit or restart) counts every update of the record, in the forced modes as
  well, and an initializing commit of either mode restarts it.
* When ``adapt_mimo_frozen`` is set the model gives the MIMO filter no update at all. An
  increment strobe with zero increments would have the same effect, and the comparison of the
  coefficient log accepts either.
* FOE_EST shows the frequency word of the vector that entered the frequency unit last. Read after
  a record, that is the record's last flush vector, because the lead-in slots of the next record
  reach the unit only once that record starts. Corrections from the last data vectors still
  change the word on the flush vectors, and the model compares FOE_EST with that final value.
* When X and Y use the same polynomial, the hypothesis with the polarization swapped and the one
  without it both pass a verification window, and the checker takes the lowest index as the
  specification states. A channel sent under hypothesis 8 to 15 is then reported as the
  hypothesis 8 lower.
* The checker refuses a lock when the 31 bits ahead of the lock vector are all zero, for every
  polynomial. For PRBS7 to PRBS23 the local generator is seeded from the last 7 to 23 of those
  bits only, so a lock whose generator starts from zero is possible and then runs against an
  all-zero reference.
