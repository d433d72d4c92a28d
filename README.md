# Vantaa-EQ

Vantaa-EQ is a dual-polarization coherent receiver equalizer and carrier-recovery block for a
modulation analyzer. Four real ADC tributaries (XI, XQ, YI, YQ) are unpacked, deskewed, cleared of
DC, normalized in gain and low-pass filtered, resampled to 2 samples per symbol by a Farrow
interpolator under a closed timing loop, filtered by a 4x4 real MIMO stage and a 2x2 complex
butterfly that adapt under a staged acquisition controller (CMA, radius-directed, frequency
acquisition, decision-directed and data-aided LMS), derotated in frequency by a block estimate
with fine tracking and in phase by blind phase search, and leave as symbols and Gray-demapped
decisions with PRBS bit-error counts and constellation statistics. It processes 8 samples per
clock, 4 symbols per clock per polarization, at one 400 MHz clock.

Two builds share one core:

| Build | Top module | File list | Data ports |
| --- | --- | --- | --- |
| Memory | `vn_eq_mem_top` | `rtl/vn_eq_mem.f` | 512-bit AXI4 master reads records and writes results |
| Stream | `vn_eq_stream_top` | `rtl/vn_eq_stream.f` | 512-bit AXI4-Stream in, 512-bit AXI4-Stream out |

Both have an AXI4-Lite register port and a level interrupt. The register map is in
`doc/interface.rst` and, for software, in `sw/vn_eq_regs.h`.

## Block diagram

```
 AXI4-Lite ──► vn_ctrl: registers, descriptor queue (8), sequencer, block commit, interrupts,
               readout windows ──► irq_o
                 │ record and block-class settings, commit marker, soft reset
                 ▼
 AXI4 read  ┌─────────┐  ┌──────────────┐  ┌────────────┐  ┌──────┐  ┌───────────┐
 or stream ►│ rdma /  ├─►│ vn_ingest    ├─►│ resampler  ├─►│ MIMO ├─►│ butterfly ├──┐
            │ sin     │  │ unpack       │  │ 256-sample │  │ 4x4  │  │ 2x2, 1 sps│  │
            └─────────┘  │ deskew ±64   │  │ buffer,    │  │ real │  └─────▲─────┘  │
                         │ DC, gain     │  │ 32 Farrow, │  └──▲───┘        │        │
                         │ anti-alias   │  │ timing loop│     │ increments │        │
                         └──────▲───────┘  └────────────┘  ┌──┴────────────┴──┐     │
                                │                          │ vn_adapt         │◄─┐  │
                                │ sample and output credits│ CMA, RDE, DD     │  │  │
                                │                          └──────────────────┘  │  │
 AXI4 write ┌─────────┐  ┌──────┴──┐  ┌──────────────┐  ┌──────────────┐  ┌─────┴──▼────┐
 or stream ◄┤ wdma /  │◄─┤ output  │◄─┤ decide, Gray │◄─┤ phase search │◄─┤ frequency   │
            │ sout    │  │ queue   │  │ PRBS BER     │  │ 32 lanes     │  │ estimator,  │
            └─────────┘  └─────────┘  └──────┬───────┘  └──────────────┘  │ derotation  │
                                             ▼                            └─────────────┘
                                  vn_stats: EVM, SNR, histograms, snapshot
```

Nothing after ingest stalls. Ingest issues a beat only against sample credits for the resampler
buffer and output credits for the output queue, so every vector in flight has room waiting at the
output. The loops after the resampler (timing, frequency, adaptation) apply a result derived from
vector n at a fixed later vector, so every output is a function of the record and the settings.

## Features

Built and checked at the top level of both builds against the bit-exact reference model:

- AXI4-Lite register file with shadow, pending and active block-class sets, an 8-entry descriptor
  queue that copies the record-class settings at push, block commit on a vector boundary with the
  effective vector index readable, soft reset that drains every bus, level interrupts, and
  readback of every loop, adaptation and statistics register.
- Memory build: 512-bit AXI4 reads in 16-beat bursts with up to 16 outstanding, a 256-beat
  landing buffer, and writes of symbols and decisions to two regions with byte-exact partial
  ends. SLVERR and DECERR end a record's input and halt the queue, BRESP errors mark the record.
- Stream build: AXI4-Stream in with framing by TLAST and the descriptor length, discard of a
  packet cut by a soft reset, and AXI4-Stream out with one vector per beat and flags in TUSER.
- Ingest: 8- and 16-bit unpacking of 6 to 10 significant bits, per-tributary deskew of -64 to
  +64 samples, DC removal and gain normalization in sample time, and a linear-phase anti-alias
  filter chosen by the oversampling ratio, whose 13-bit output keeps its overshoot, issued against
  sample and output credits.
- Resampler: 256-sample buffer per tributary, 32 cubic interpolators with 13-bit outputs, 32-bit
  NCO for 1.25 to 8 samples per symbol, flush vectors and the valid-sample count on the last vector. The timing loop
  forms a band-edge tone per real tributary and the ten entries of their 4x4 tone matrix, pulls in
  the clock offset at the record start from the angle of lag products of sub-block sums, corrects
  the step with a provisional rate part-way through, loads its integrator and a target held at the
  handover phase (a held record starts half a symbol in; with HOLD clear the target walks to half a
  symbol), and then tracks with a second-order loop on
  the phase of the smoothed matrix against the pull-in reference, with a clamp that also sets the
  output credits and corrections applied 32 vectors later. The tones leave on a port of their own.
- 4x4 real MIMO filter (1 to 15 taps) and 2x2 complex butterfly (3 to 31 taps, three-multiplier
  products), host or center-tap coefficients, tap counts switched by commit on a vector boundary.
- Adaptation engine: CMA, radius-directed (16- and 64-QAM), decision-directed and data-aided
  errors, the last two formed after the phase search and rotated back into the butterfly frame.
  In automatic mode an acquisition controller leads each record through blind CMA, blind
  radius-directed, frequency acquisition and decision-directed stages on smoothed error measures
  against threshold registers or per-stage update limits, with an acquisition tap count of the
  butterfly, CMA step points and masks of the adapting MIMO taps. A polarization whose PRBS
  checker is locked adapts from the regenerated PRBS symbol, read with its own vector. Increments
  are tagged by stage and attempt, and a lock timeout or a determinant-monitor firing restarts
  from the next of a list of initial butterfly states, with ACQ_FAILED and an interrupt after the
  last attempt. Forced modes and a frozen first stage remain. Delayed LMS from one symbol per
  polarization per vector, summed over at least 88 vectors and applied 96 vectors later (or the
  short blind loop below). The first stage adapts from the butterfly error mapped back through
  the conjugate transpose of the butterfly center taps, or is frozen. A singularity guard mirrors the X filters into the Y filters
  for the first updates, and a coefficient snapshot is readable by the host while the record runs.
- First-stage calibration (stage 0), entered at a record start, an initializing commit and an
  alias restart: the I-Q skew of each polarization from the phase of its I and Q tones over its own
  blocks, loaded into the first stage as fractional delays from a generated table, a cross filter
  of c times the partner's taps and a gain factor nudged from zero-lag moments of the first stage's
  output, a weak-tone status and readouts (CAL_STATUS, CAL_SKEW, CAL_X, CAL_Y). The results are
  stored and reloaded at every restart, and skews read near half a symbol give alias candidates
  that the restarts try in a fixed order, the first attempt taking the read skew itself. Blind
  adaptation starts no earlier than the timing loop's handover. The first stage can be held
  through the blind stages.
  Stage 0 is off at reset, and the acquisition and accuracy records enable it.
- Short blind loop: the blind stages can run at a delay of 32 vectors and intervals down to 8,
  with the error taken at the butterfly output and a butterfly gradient engine of their own, while
  the first stage is frozen or held. Unsupported delays and intervals are refused at commit.
- Frequency unit: a coarse estimate from the fourth powers of the symbol pairs on the QPSK-like
  rings, both polarizations, at one fixed scale, summed over every block of the frequency stage and
  written into the 4-phase derotation NCO 48 vectors after each block end, fine tracking from the
  phase search's unwrapped phase per block in the decision-directed stage, and an alias restart a
  quarter of the baud rate away after a timeout near the edge of plus or minus one eighth of the
  baud rate. Open, staged, coarse-only and tracking-only modes.
- Blind phase search with 8 to 64 test phases (64 at half rate), windows of 9 to 65 symbols,
  exact squared distances with each error part limited to 127 (so a 64-QAM symbol beyond the
  outer levels keeps a distance that grows with its error), 21-bit window sums with their history
  in RAM, unwrap and cycle-slip flags.
- Gray demapping of QPSK, 16- and 64-QAM, PRBS 7, 15, 23 and 31 checking with self-synchronization
  over 16 hypotheses, and 48-bit counters. A window passes only with 256 or more one bits among
  its checked bits, and a lock on an all-zero seed is refused, so a constant stream never locks.
- Statistics: error and reference power accumulators per polarization (48 bits, the host forms
  EVM and SNR), a 64x64 constellation histogram per polarization in eight single-port RAM copies
  that counts every symbol, and a 4,096-symbol snapshot triggered by record start, cycle slip, loss
  of lock or the host. Interrupts for PRBS lock, loss of lock, cycle slip, snapshot and the
  determinant monitor.
- Every array over 4,096 bits is built from the ASAP7 SRAM and register-file macros through the
  RAM wrappers, which carry their own simulation models of the macros.

## Documents

| Document | Content |
| --- | --- |
| `doc/interface.rst` | Ports, registers, record lifecycle, layouts and the arithmetic of every unit |
| `doc/design_review.rst` | Faults found in the plan and the design, their fixes and the tests that cover them |
| `doc/verification.rst` | Test plan, mutant table outcome, accuracy and acquisition runs |
| `doc/model.rst` | Reference model and case-file formats |
| `doc/formal.rst` | Formal properties and results |
| `syn/README.rst` | Constraints |
| `tools/README.rst` | The flow's tools, their versions and the steps each runs |

## Running

The test command, run by CI on a clean clone, is:

```
make -j6 lint elab && make -j6 throughput test formal mutants coverage
```

A run of `.ci/run` on a clean clone with an empty HOME took 30 minutes (1,817 s) on this 8-core
machine when idle, on the tree before the 13-bit samples and the ten top-level test runs added
with them. The present tree has not had a timed run on an idle machine. The top-level models are compiled file by file at
-O1, because at Verilator's default of one grouped file per job and -Os each took about 25
minutes to compile.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on both builds. Waivers are in `rtl/lint/waivers.vlt` and beside the lines they cover, each with its reason. |
| `make elab` | Synthesis lint of both builds: no latch, combinational loop, undriven or multiply driven net |
| `make test` | Model self-tests, the unit testbenches (stream input, ingest, anti-alias filter, resampler, timing detector, phase search, adaptation engine, its gradient engines with the carry-select adder, adder tree, frequency unit), and 115 top-level test runs (72 tests, 43 of them in both builds) under Verilator and again under the simulator (listed in `doc/verification.rst`) |
| `make throughput` | The throughput run (memory build, one million symbols), with the loops open and again with both loops closed, and the long record `ratio_long` (150,000 symbols at 5.377 samples per symbol with the timing loop closed) |
| `make formal` | Formal proofs, then every proof's properties as concurrent assertions in a random simulation of the same wrapper (`make formal-sim`) |
| `make mutants` | Every row of the mutant table, each fault on a copy of the tree (`dv/mutants/`), four rows at a time (`MUTANT_JOBS`) |
| `make coverage` | Line and branch coverage of the RTL, merged from the data that each top-level test writes under Verilator in `make test` (the Verilator models count coverage), against 90%, with exclusions and their reasons in `dv/coverage_exclusions.txt` (none so far), and the hits of the plan's 71 cover points (verification plan, Cover points), each of which must be hit unless `dv/cover_exclusions.txt` gives its reason (none so far). A listed test that left no data fails it. |
| `make synth` | Synthesis of every unit and of both builds at the ASAP7 slow corner |
| `make accuracy` | The two accuracy records through the memory build, checked against the model, and their output SNR against the double-precision twin, with `ACC_SETTINGS` for block settings in place of the records' own (outside CI) |
| `make acquisition` | Seeded random acquisition cases through the memory build, each checked against the model, with the misses listed: 4 by default, `ACQ_CASES=200` for the full set (outside CI) |
| `make acquisition-twin` | The staged acquisition of the double-precision twin over the same draws, `ACQ_CASES=200 ACQ_JOBS=2` for the full set, `ACQ_ORACLE=cal`, `freq` or `both` for the oracle runs and `ACQ_TWIN_SETTINGS` for settings of the twin's own (outside CI) |
| `make noise-budget` | The fixed-point noise budget of the chain in the steady state, 16-QAM at 18 dB and 64-QAM at 24 dB, on the accuracy channels and on the same channels at 4 samples per symbol with the ingest loops on, each unit against its unrounded form on the same input and against its share of the accuracy target (interface specification, Fixed-point accuracy). It fails when a unit exceeds its share or the units together lose more than 0.3 dB (outside CI, about two minutes) |
| `make timing-twin` | The timing pull-in of the twin over the front end of the same draws (outside CI) |
| `make pnr` | Layout of every unit in `syn/layout/units.txt` and its summary, or of one unit with `make pnr-<unit>` (outside CI) |
| `make pnr-equiv` | Equivalence of every routed netlist with its RTL from a hardware reset (from any power-up with `PNR_EQUIV_RESET` empty), or of one unit with `make pnr-equiv-<unit>` (outside CI) |
| `make gate` | The top-level test `short_records` and the start from X on the synthesized netlist of each build (outside CI) |

Build products go to `build/`. The tools and the commands for them are described in `tools/`.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Throughput, memory build, 1,000,000 symbols, 2 samples per symbol, 8-bit samples, 200-clock read latency, 10% of R and W beats stalled | at least 3.8 symbols per clock per polarization | 3.99 with the loops open and 3.99 with the timing loop and the coarse frequency estimate closed (1,000,000 symbols in 250,506 clocks each, results bit-exact with the model), on the present tree | `make throughput` |
| Accuracy: output SNR against the double-precision twin, 16-QAM at 18 dB and 64-QAM at 24 dB with the full impairment set | within 0.3 dB | 16-QAM met with stage 0 off (a block setting, its reset value): 0.02 dB below the twin at most, block 15.02 / 15.24 dB against 15.01 / 15.25 dB (X / Y), locked from symbol 80,476 and measured over symbols 81,500 to 99,932. Not measured with the records' settings, which enable stage 0: the 16-QAM record locks from symbol 97,884, which leaves too few symbols. 64-QAM not measured: the record locks in neither the block nor the twin, with stage 0 on or off. Both records are bit-exact with the model in both runs | `make accuracy`, and `make accuracy ACC_SETTINGS='{"cal_enable": 0}'` |
| Acquisition: seeded random polarization states and impairment sets locked within 100,000 symbols from center taps | at least 196 of 200 | Not met: 88 of 200 on the present tree (16-QAM 85 of 100, 64-QAM 3 of 100), every case bit-exact with the model and its symbol count within one of the channel's ratio. Misses: 85 with a loaded skew more than a quarter symbol from the channel's (16-QAM 14, 64-QAM 71), 12 with the frequency word off (16-QAM 1, 64-QAM 11) and 15 64-QAM with a closed eye. On the tree before the 13-bit samples: 92 of 200 (16-QAM 89 of 100, 64-QAM 3 of 100) with stage 0 enabled, every case bit-exact with the model and its symbol count within one of the channel's ratio. Locks from symbol 72,212 (median 86,068). Misses: 81 with a loaded skew more than a quarter symbol from the channel's (16-QAM 10, 64-QAM 71), 11 64-QAM with the frequency word off, 15 64-QAM with a closed eye and one 16-QAM with an open eye. The twin locks 122 of the same draws. Without stage 0, on the tree before it, 85 of 200 (82, 3) | `make acquisition ACQ_CASES=100 ACQ_JOBS=2`, with `ACQ_FIRST=0` and `ACQ_FIRST=100` |
| Acquisition of the same 200 draws by the staged sequence in the double-precision twin, at the settings of the acquisition records | at least 196 of 200 | Not met: 122 of 200 (16-QAM 93, 64-QAM 29) with stage 0, against 109 (88, 21) without it. On draws 200 to 399, which no setting was tuned on, 122 (87, 35) with stage 0 and 117 (89, 28) without. The earlier documented 113 and 134 on draws 0 to 199 are not reproduced with the front ends computed afresh, and the cause is not found. The twin with the specification's alias rule and short-loop timing gives the same 122 and 122, case by case. The short blind loop with the first stage held locked 7 of draws 0 to 39 against 24 for these settings | `make acquisition-twin ACQ_CASES=200 ACQ_JOBS=2` with `ACQ_TWIN_SETTINGS='{"cal": 1}'` or `'{"cal": 0}'`, and `ACQ_FIRST=200` |
| The same draws with oracle settings of the twin, measured before the frequency delay changed from 24 to 48 vectors except the last | at least 196 of 200 | first stage at the channel's exact inverse 165 of 200 (96, 69), frequency word at the channel's offset 138 of 200 (82, 56), both 171 of 200 (99, 72) | `make acquisition-twin ACQ_CASES=200 ACQ_JOBS=2 ACQ_ORACLE=cal`, `freq`, `both` |
| Symbol count within one of samples divided by the ratio, over the front end of the 200 acquisition draws, with the timing pull-in of the twin | 200 of 200 | 200 of 200, worst 0.544 symbol, no slip, measured before the twin read its settings in register units (its self-tests give the same behaviour since) | `make timing-twin ACQ_CASES=200 ACQ_JOBS=2` |
| Setup slack at the ASAP7 slow corner, 2,500 ps clock, layout estimate of the synthesis tool | 0 ps or more | Met by both builds on the present RTL, with the 13-bit samples. Memory build by 65.5 ps (4.21 million cells, 0.819 mm2, latest path in the statistics unit's histogram), stream build by 64.5 ps (4.13 million cells, 0.797 mm2, latest path in the acquisition controller). Before the widths changed the memory build met by 120.3 ps (4.11 million cells) and the stream build by 9.6 ps (3.99 million cells). The adaptation engine alone met by 9.6 ps, the MIMO filter by 7.7 ps and the butterfly by 2.5 ps on earlier RTL, and the other units by 1 to 10 ps on the tree before stage 0 | `make synth` (units one by one, `build/syn/<unit>/synth.log`) |
| In-band SNR at 8 samples per symbol, 64-QAM, 24 dB channel SNR with white receiver noise | within 1 dB of 24 dB | 24.04 dB (X) and 24.09 dB (Y), and 18.03 dB with the anti-alias filter bypassed | `make test-model` |
| Fixed-point loss of the chain against the twin in the steady state, converged taps, 16-QAM at 18 dB and 64-QAM at 24 dB (X / Y) | at most 0.3 dB, the accuracy target | Met: -0.002 / 0.004 dB (16-QAM) and 0.005 / 0.002 dB (64-QAM) on the accuracy channels, 0.005 / 0.010 dB and 0.028 / 0.019 dB at 4 samples per symbol with the ingest loops on. With the 12-bit saturated outputs of the earlier tree the resampler lost 0.35 dB and the anti-alias filter 0.27 dB on 64-QAM | `make noise-budget` |
| Fixed-point loss of each unit against its share of the specification's budget (interface specification, Fixed-point accuracy) | every unit within its share | Not met by a small margin: at 4 samples per symbol with the ingest loops on, the ingest gain stage loses 0.0202 dB in X on 64-QAM against its share of 0.02 dB, from its 12-bit saturation. Every other unit lies within its share in both runs, the resampler at most 0.001 dB against 0.03 dB | `make noise-budget` |
| Loss of the phase-search distance quantization against the unquantized twin, QPSK, 16-QAM at 18 dB, 64-QAM at 24 dB | at most 0.1 dB (asserted) | at most 0.04 dB | `make test-model` |
| Loss of the closed timing and frequency loops of the model against the twin | at most 0.3 dB (asserted) | Not met, a known failure of the model tests: QPSK at 14 dB and 100 ppm 9.58 / 9.44 dB against the twin's 10.21 / 10.02 dB, and 16-QAM at -100 ppm and 64-QAM from a start at the offset further off | `make test-model` |
| Output SNR of the model and its twin with CMA adaptation from center taps (X / Y) | within 0.3 dB | 16.57 / 16.42 dB against 16.56 / 16.42 dB | `make test-model` |
| Formal proofs (read DMA, resampler buffer, FIFO, commit, descriptor queue, AXI4-Lite slave, output-queue credits, write DMA) | all pass | 19 of 19 tasks pass. The same properties pass as concurrent assertions in 8 random simulations of the proof wrappers, with every cover point reached | `make formal` |
| Routed netlist proved equal to its RTL, from reset, on the earlier tree | every laid-out unit | 25 of the 27 units and submodules of the first table under Layout proved. vn_adapt_err and vn_foe gave no answer within 1,500 s, and the modules of the second table were not run | `make pnr-equiv-<unit>` |
| Synthesized netlist of each build (full size), top-level test `short_records` without the bound monitors, earlier tree | pass | pass on both builds, 12 records each bit-exact with the model | `make gate-test-mem`, `make gate-test-stream` |
| Synthesized netlist of each build started from X: every ready, valid, response and interrupt output known after reset, earlier tree | pass | pass on both builds, 72 clocks through 4 writes and 7 reads | `make gate-xstart-mem`, `make gate-xstart-stream` |
| Line and branch coverage of the RTL over the 115 top-level test runs, both builds, and the plan's cover points | 90% of lines and of branches, every cover point hit or excluded with its reason | 97.9% of 6,837 lines, 97.5% of 7,579 branches, 71 of 71 cover points hit over the 111 passing runs (the 4 known failures not counted) | `make coverage` |
| Mutant table, 30 one-line faults, each on a copy of the tree | every row killed or proved equivalent, at most two waived | 27 killed, 2 proved equivalent (M06, M08), 1 waived (M27) | `make mutants` |

## Known issues

Each line is a target not met, a check not run or a weakness found so far.

- The acquisition, accuracy, layout and synthesis figures below and in the results table were
  measured before the phase search's error limit rose from 31 to 127 and before stage 0 loaded
  the nearer skew candidate (the register field ALIAS_ZERO is gone), and have not been repeated.
  The accuracy and acquisition records keep stage limits that exceed the specification's attempt
  budget of 5,400 vectors, because within it blind adaptation at an interval of 88 does not
  acquire the accuracy records (`test_acq.BudgetTest`, an expected failure). The timing walk,
  the single gradient engine and the stored tone reference for kept coefficients are not yet in
  the design.

- The acquisition target is not met. The staged acquisition with stage 0 and the alias schedule is
  specified, modelled and built in both builds, with its settings as registers at the twin's
  values. Its double-precision twin locks 122 of the 200 draws against 196 required (the same with
  the specification's alias rule and short-loop timing in the twin), and even with the first stage
  at the channel's exact inverse and the frequency word at the channel's offset it locked 171 on an
  earlier tree, because decision-directed adaptation does not converge from the marginal eye that
  blind adaptation reaches on many 64-QAM draws. `make acquisition ACQ_CASES=200` on the RTL locked
  92, against 122 for the twin, almost all of the loss on 64-QAM (3 of 100 against 29), with every
  case bit-exact with the model. Most of that loss comes from the phase search's limit of 31 on
  each error part of its distances. With the block's distances the twin locks 2 of the 14 64-QAM
  draws among 1 to 99 that it locks with its own, and without the limit the model locks 13 of those
  50 draws. The block's stage 0 also ends 279 vectors later than the twin's, which costs the twin 4
  of the 14, and on that tree the resampler's 12-bit output cost a few more (verification plan,
  Acquisition against the twin). These figures were measured before the 13-bit samples. On the
  present tree the RTL locks 88 of the 200 (16-QAM 85, 64-QAM 3). Every 64-QAM lock of either chain
  comes after symbol 92,000. In 80 of the 81 misses with a wrongly loaded skew the skew left wrong
  was an ambiguous read that the defaults load as zero (`cal_alias_zero` 1), and the alias schedule
  needs more attempts than fit in the record at an interval of 88 and a delay of 96.
- One read skew of the 400 polarizations of `make acquisition ACQ_CASES=200` lies outside the
  specification's read limit of 0.18 symbol. It is X of case 186, 0.226 symbol off at a DGD of
  0.44 symbol and -85 ppm (0.221 before the 13-bit samples), while the limit was measured with no
  clock offset. The rms over all 400 is 0.036.
- The gain stage of ingest saturates at 12 bits, which clips the rail samples of a clipping ADC
  whenever its gain lies above one. At 4 samples per symbol with the ingest loops on this costs
  0.0202 dB on 64-QAM, just beyond its share of 0.02 dB in the specification's fixed-point budget,
  so `make noise-budget` fails (verification plan, Fixed-point noise budget). A wider gain output
  would widen the anti-alias filter and the resampler input again, and is not made.
- `make accuracy` does not measure the target with the records' settings. Stage 0 loads zero
  skew for the ambiguous read of the 16-QAM record's X polarization (an I-Q skew of 0.4 symbol),
  which moves its lock to symbol 97,884, too late for the 16,384 symbols of the measurement, and
  the 64-QAM record locks in neither the block nor the twin. With stage 0 off the 16-QAM record
  meets the target (0.02 dB below the twin at most), and the 64-QAM record still does not lock.
- The short blind loop is built but gains nothing at the present settings, so the acquisition
  and accuracy records keep the blind stages at an interval of 88 and a delay of 96. It needs the
  first stage held or frozen, and on draws 0 to 39 of the twin a held first stage locks 5 and the
  short loop with it 7, against 24 for the defaults, because with an ambiguous read loaded as zero
  skew a held first stage never learns the pairing (`make acquisition-twin ACQ_CASES=40`, settings
  in the verification plan). The twin applies a short update's increments 32 vectors after it and
  its decision after 96, and passes over short updates while a decision is pending, as the block
  does. With the MIMO filter adapting (`cal_hold` 0) the twin still runs the short delay, which
  the block refuses at commit. The short loop's own gradient engine and history make the adaptation engine 1.10
  million cells against 0.70 million without it.
- The alias schedule rule that a timeout of an attempt begun by an alias restart advances the
  alias came from the top-level test `cal_pair`, in which the plan's rule never reached the
  needed pairing. The twin follows it as well, but at the defaults no attempt times out within
  the record (every case of both 200-draw sets ends in its first attempt), so no twin run has
  exercised it.
- With HOLD set, its reset value, the symbol count holds on a record of any length only while the
  drift up to the handover stays below half a symbol (Resampler and timing, Range). That leaves
  103 ppm for the error of the provisional rate, a single product of two sub-blocks, at the ends
  of the tracking range at 2 samples per symbol, and 41 ppm at 1.25 samples per symbol. The error
  has not been measured in the block. In the twin's held timing it reached 275 ppm, and draws 10
  and 37 of 0 to 39 missed the count by 1.09 and 1.01 symbols (verification plan, Held timing and
  the attempt budget). With HOLD clear the target walk keeps the former limit, and short records
  at positive offsets can end with a count off by more than one.
- A held record starts half a symbol in and keeps the timing where its pull-in left it, so with
  center taps its symbols are sampled about half a symbol from the instants that an open record
  samples. Records that keep or load coefficients should clear HOLD, because no step to a stored
  tone reference is made at the handover.
- With the loop open no provisional correction acts, so TIMING_RATE reads about twice the clock
  offset whenever the residual sum is not empty.
- `cal_commit` fails in both builds since the pull-in's reset values moved the handover from 575
  to 831 and the held timing starts half a symbol in: no record acquires in the model, and in
  the memory build the RTL's adaptation path differs from the model from MIMO vector 1679 of
  record 0 on, with the resampler output equal. Both are listed in `dv/tests/known_failures.txt`.
- With HOLD set the rate r = r_a + r2 misses the offset by up to 34 ppm on the clean QPSK
  records of `pull_range_held` at plus and minus 220 ppm (185.6 and -190.0 ppm read), where the
  case allows 25 ppm, in the model, the RTL and the twin's held loop alike. The residual rate
  comes out against the error that the provisional rate left (-18.4 ppm where 15.9 ppm was left
  at +220 ppm), and the cause is not found. `pull_range_held-mem` and `pull_range_held-stream`
  are listed in `dv/tests/known_failures.txt`.
- `test_loops.TwinTest` stays an expected failure. It runs its timing records with HOLD clear,
  because a held start leaves center taps half a symbol off, and there the model falls 0.9 to 1.0
  dB short of the twin with the 12 sub-blocks of the reset values. In the 64-QAM record from a
  start word at the offset both chains lose the carrier, the model 0.75 dB below the twin. The test
  measures only symbols 4,000 to 4,191. `test_twin_loops.py` checks that the model's held timing
  follows the twin's held loop within 0.01 symbol.
- In scratch runs of the model on 64-QAM with a residual frequency of 1.5e-3 to 2e-3 turn per
  symbol, the model's phase search slipped where the twin's held (one record per offset, not in
  the tree). `test_bps_quant` runs with no residual frequency, so it cannot show this. The same
  runs found that the channel generator's default scale clips 64-QAM corner points at the ADC.
- The timing detector's sub-block sums (20 adders of 47 bits) keep adding every vector after the
  pull-in, where nothing reads them, which costs power for the whole record. Holding them outside
  the pull-in would save it.
- No weakest tone for the pull-in is stated, because the provisional and residual rates have not
  been swept over tone strength and noise. The per-tributary tone port is checked against the model only in the resampler's unit
  testbench, because no unit of the block reads it yet.
- On 64-QAM the data-aided reference is covered only by the decision unit's reference logic in
  its top-level tests, because no short 64-QAM record locks.
- The frequency unit's testbench takes its expected values from a reference of the
  specification written apart from the model by the unit's designer.
- An automatic initializing commit followed by a forced one on the next vector needs two pending
  sets one vector apart, which neither the block (one commit in flight) nor the adaptation unit
  testbench (one pending set per record) can produce, so no test reaches it. A probe of the
  sequencer alone, outside the test suite, follows the specification's rule.
- With the shortest stage-0 run and vectors back to back, the end of stage 0 reaches the sequencer
  6 clocks after the entry vector, so the path from the MIMO input to the sequencer can grow by 5
  clocks. `seq_cal_end_after_entry` fires beyond that (checked with a copy of the stage-0 unit that
  sends the end early). It does not see an end that overtakes a record start after a record that
  ended inside stage 0. The stage-0 unit asserts its own side of the margin: the end of an entry's
  run leaves no sooner than 64 clocks after the entry (`cal_end_after_entry`), and every end leaves
  with its load vector at least 24 vectors ahead of the MIMO input (`cal_end_ahead`). The end of a
  wait for the timing handover is queued by the sequencer itself when it takes the entry.
- A restart load taken with the entry vector of a record start or initializing commit is not
  shown in CAL_STATUS, CAL_SKEW, CAL_X and CAL_Y. They show the reset values of the entry from the
  next clock, and the specification's clock rule does not say which of the two comes first. The
  tests read these fields after the record, so none of them checks the clock of a change.
- The adaptation sequencer decides each vector in one long combinational chain (a 32-bit match
  that selects the stage and its delay, three 32-bit compares and the guard selects), and the
  restart at every pending point adds two 32-bit compares beside it. The energy-error gain of the
  short loop's error path and the stage-0 moment scaling each hold two adder levels after a wide
  shift. These are the first paths to look at if the adaptation engine stops meeting the clock.
- The butterfly tap mask is written in both the long and the short update path, and the center
  image of stage 0 repeats the MIMO filter's center set. The short loop's second sequencer leaves
  its statistics, determinant and update outputs unused, which synthesis removes.
- Adaptation updates come at most every 88 vectors and apply 96 vectors late, because the engine
  holds one set of increments at a time. The center taps used by the first-stage mapping and the
  determinant monitor are captured every 64 vectors, and the guard mirrors the X filters as they
  stood 8 vectors before the update, so a host load of the X filters inside those 8 vectors is
  mirrored only at the next guarded update. A snapshot request that sees no further data vector
  of its record waits for the next record.
- The top-level adaptation tests check bit-exactness, not convergence. In their short records the
  64-QAM radius-directed and the 16-QAM decision-directed cases do not reach PRBS lock.
- The specification's accuracy of stage 0 comes from the twin's run over 400 polarizations with
  no clock offset, rounded up. `cal_readout` checks the read skew on records with clock offsets
  of 169 and 181 ppm as well, where it held. No accuracy is specified for skew and imbalance read from the
  first-stage taps once they adapt.
- The coarse frequency estimate is unambiguous within one eighth of the baud rate of the start
  word. Only a lock timeout with the estimate within the alias margin of that edge starts the
  next attempt from the alias, and only `acq_restart` reaches it in a test.
- At exactly 1.25 and 8 samples per symbol the timing step can only move inwards, so only one sign
  of sample-clock offset is tracked there. The tracking range is the clamp divided by the step
  (244 ppm at 2 samples per symbol with the largest clamp).
- A statistics clear takes 4,096 clocks, and symbols that arrive meanwhile are not counted. At most
  one snapshot capture starts per record, and one that runs past the record end continues into the
  next record. The power accumulators round once per vector, in units of 16 LSB squared.
- Both builds meet the clock by about 65 ps on the present RTL, and the adaptation engine alone
  met it by 9.6 ps, the butterfly by 2.5 ps and the MIMO filter by 7.7 ps on earlier RTL. At those
  margins synthesis trades the spare time of the product stages for area, so more RTL pipelining
  there does not buy margin. The units have not been synthesized one by one on the present RTL,
  so the 13-bit MIMO products and adder tree, the 47-bit smoother of the timing detector and the
  wider Farrow stages have no figure of their own. Netlists timed with ideal clocks and no
  buffering show about -3,450 ps in both builds on the read address of the short loop's
  butterfly history RAM, where the head of the short loop's error queue passes an adder into one
  unbuffered net to the address pins of 28 macros. Synthesis reports 28 nets in each build that
  drive many register pins, among them 603 pins in the stage-0 arctangent of the stream build,
  and leaves their buffers to layout. Units alone showed negative netlist slack on earlier RTL in
  the adaptation engine (-2,888 ps), the phase search (-2,391 ps), the write DMA (-934 ps), the
  butterfly (-358 ps), the MIMO filter (-225 ps), the resampler (-204 ps), the frequency unit
  (-166 ps), the ingest (-113 ps) and the statistics unit (-95 ps).
- Layout passes every unit and submodule of `syn/layout/units.txt` laid out so far (verification plan, Layout),
  but the rows were measured before the adder tree's carry-select levels and the butterfly
  gradient fix, so vn_adapt_grad_bfly, vn_mimo and vn_butterfly have not been laid out in their
  present form, and the butterfly's layout has not run to its end. The
  resampler loop alone meets setup by only 2.8 ps on a path from port to port, which inside the
  resampler runs from one NCO register to the next. `make pnr` as one run has not been made.
- Equivalence of the routed netlists from reset is proved for 25 units and submodules.
  vn_adapt_err and vn_foe gave no answer within 1,500 s (vn_adapt_err none within 3,088 s either,
  with 29,331 compare points open), and the modules past 40,000 cells laid out whole have not been
  checked. The claim from any power-up (`PNR_EQUIV_RESET` empty) found no
  relation between the registers of vn_adapt_err within 1,028 s, because a netlist may power up
  in a state that the RTL lacks.
- Hold repair in layout still adds many buffers with 20 ps of hold uncertainty: 24% of the routed
  cells of vn_outq, 20% of vn_wdma, and 16,380 in vn_adapt_grad_mimo.
- Synthesis warns that the read of `vn_fifo_flop` can pass the end of its 24- and 40-entry
  arrays, the read of the 12-entry block store in `vn_ted_pull` and the read of the 129-row
  fractional-delay table in stage 0. The pointers wrap at the last entry, which no assertion
  states. The block store's indices and the table index are bounded by assertions.
- The RAM tiling follows least macro area, which gives 38 small macros for each write-DMA buffer
  and 192 register files for the phase-search window, and layout may prefer fewer, larger tiles.
- Coverage counts lines and branches as Verilator defines them. Five cover properties outside the
  plan's table had no hit in the CI run and are reported without failing the job:
  `vn_adapt.adapt_short_and_long_c`, `vn_foe.foe_cover_events`,
  `vn_foe_track.foe_track_cover_depth`, `vn_prbs_check.zero_seed_c` and
  `vn_win_port.read_timed_out`. The too-few-ones check refuses an all-zero PRBS stream before the
  zero-seed check, and every window read is answered in time, so the window port's time-out cannot
  be reached from the ports. The per-file figures (`build/cov/report.txt`) show the lowest coverage
  in the arctangent (83% of lines) and the stream input (87%).
- With the same PRBS polynomial on X and Y the hypotheses with and without polarization swap
  both verify, and the checker reports the lower one.
- Mutant M12 (stream input stop) is killed only by the stream-input unit testbench. The
  sequencer raises the source stop only after a write error, which the stream output never
  reports, so no top-level test of the stream build reaches it. `mem_stop` drives the same stop in
  the memory build. M11 is killed only by the response time of a refused
  readout word. M27 is waived with the reason given in `dv/mutants/waivers.tsv`. M20 left the
  table because its copy does not elaborate, and M31 was drawn in its place.
