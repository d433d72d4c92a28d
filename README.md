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
  the step with a provisional rate part-way through, loads its integrator and a target at the
  handover phase (a closed record starts half a symbol in; with HOLD the target stays there unless
  it lies beyond three eighths of a symbol, and with HOLD clear it walks to TARGET, kept a quarter
  of a symbol from either end, waiting whenever the loop lags it by an eighth), and then
  tracks with a second-order loop on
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

A run of `.ci/run` on a clean clone with an empty HOME took about 30 minutes on the present tree on this 8-core machine. The top-level models are compiled file by file at -O1, because at Verilator's default of
one grouped file per job and -Os each took about 25 minutes to compile.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on both builds, waivers with their reasons in `rtl/lint/waivers.vlt` and beside the lines they cover |
| `make elab` | Synthesis lint of both builds: no latch, combinational loop, undriven or multiply driven net |
| `make test` | Model self-tests, the unit testbenches and the top-level test runs under Verilator and again under the simulator (verification plan, Tests) |
| `make throughput` | The one-million-symbol throughput run with the loops open and closed, and the long record `ratio_long` |
| `make formal` | Formal proofs, then their properties as concurrent assertions in random simulations (`make formal-sim`) |
| `make mutants` | Every row of the drawn and the reported mutant tables, each fault on a copy of the tree (`dv/mutants/`) |
| `make coverage` | Line and branch coverage over the top-level tests against 90%, and the plan's cover points (exclusions with reasons in `dv/coverage_exclusions.txt` and `dv/cover_exclusions.txt`, none so far) |
| `make accuracy`, `make acquisition`, `make acquisition-twin`, `make timing-twin`, `make noise-budget` | Target studies outside CI (verification plan, Accuracy and Acquisition) |
| `make synth`, `make pnr`, `make pnr-equiv`, `make gate`, `make gate-unit-<unit>` | Synthesis, layout, equivalence and gate-level checks outside CI (`tools/README.rst`, `syn/README.rst`) |

Build products go to `build/`. The tools and their commands are described in `tools/`.

## Measured results

Each figure is described in the verification plan with the tree it was measured on.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Throughput, memory build, 1,000,000 symbols, 2 samples per symbol, 8-bit samples, 200-clock read latency, 10% of beats stalled | at least 3.8 symbols per clock per polarization | 3.99 with the loops open and 3.99 closed (3.992 each), bit-exact with the model | `make throughput` |
| Accuracy: output SNR against the double-precision twin, 16-QAM at 18 dB, 64-QAM at 24 dB | within 0.3 dB | Not met. 16-QAM locked from symbol 73,820: 14.43 / 14.73 dB against the twin's 1.77 / 14.87 dB (X / Y), so only Y is compared with a converged twin (0.14 dB below it). 64-QAM does not lock in the block or the twin | `make accuracy` |
| Acquisition within 100,000 symbols from center taps, 200 seeded draws | at least 196 of 200 | Not met. 19 of draws 0 to 39 (16-QAM 13, 64-QAM 6), every case bit-exact with the model, symbol count included; 88 of 200 on the tree before the held timing | `make acquisition ACQ_CASES=40 ACQ_JOBS=4` |
| Acquisition of the same draws by the double-precision twin, stage 0 on | at least 196 of 200 | Not met: 126 of 200 (16-QAM 88, 64-QAM 38) | `make acquisition-twin ACQ_CASES=200 ACQ_JOBS=2 ACQ_TWIN_SETTINGS='{"cal": 1}'` |
| Symbol count within one of samples divided by the true ratio: short records at +100 to +220 ppm, held and with HOLD clear; HOLD clear with TARGET near either end up to 240 ppm | every record | Met in both builds | `make test-pull_count-<build>`, `make test-pull_count_walk-<build>`, `make test-pull_count_ends-<build>` |
| Symbol count within one in the model, 1,200 records of four classes (symbols joined by straight lines, clean, noisy, impaired) at up to 230 ppm, HOLD clear at five targets and HOLD set | every record | Met, 1,200 of 1,200 at every target and with HOLD set | `make count-study` |
| Setup slack, ASAP7 slow corner, 2,500 ps, synthesis estimate and timing as a whole | 0 ps or more | Not met: every unit, the core and both builds meet on the estimate (vn_adapt 35.1 ps, the core 89.2 ps); the core and both builds miss in the timing as a whole by 181.7, 131.5 and 134.8 ps on product paths (verification plan, Synthesis) | `make synth` |
| Layout: routed, no DRC violation, no negative setup or hold slack at both corners, the builds unit by unit (55 units of `syn/layout/units.txt`, the large units by their submodules, each unit's own logic with its submodules as black boxes) | every unit | Met: all 55 units pass on the present RTL, vn_adapt (own logic) at 59.1 ps setup; 52 were laid out before the last change of the adaptation engine, which left their RTL as it was (verification plan, Layout) | `make pnr` |
| Routed netlist equal to its RTL | every laid-out unit | Not met: 53 of the 55 present layouts proved; vn_adapt_cal_image undecided within the budget (3,068 s), vn_adapt_err's run cut off before it ended (verification plan, Netlist checks) | `make pnr-equiv-<unit>` |
| Fixed-point loss of the chain against the twin, steady state | at most 0.3 dB | at most 0.028 dB | `make noise-budget` |
| Fixed-point loss of each unit against its share | within its share | Not met: the ingest gain stage 0.0202 dB against 0.02 dB | `make noise-budget` |
| Loss of the phase-search distance quantization | at most 0.1 dB | at most 0.04 dB | `make test-model` |
| Closed loops of the model against the twin | at most 0.3 dB | Not met, an expected failure of `test_loops.TwinTest` | `make test-model` |
| Formal proofs | all pass | 19 of 19 | `make formal` |
| Line and branch coverage, cover points | 90%, every point hit or excluded | 98.1% of lines, 97.6% of branches; cover points as in the verification plan | `make coverage` |
| Mutant tables, 30 drawn one-line faults and 1 reported | every row killed or proved equivalent, at most two waived | 28 killed, 2 equivalent, 1 waived | `make mutants` |
| Synthesized netlist: `short_records` and the start from X | pass | pass in both builds on an earlier tree; on the memory build before the short loop's registered read, `short_records` passes and the start from X failed on a stale expectation of the testbench, since corrected (Known issues) | `make gate` |
| Routed netlist of vn_ted_pull and vn_resampler in its unit testbench | pass | pass on the present layouts (vn_resampler with vn_ted_pull from its netlist and the other boxes from the RTL) | `make gate-unit-vn_ted_pull`, `make gate-unit-vn_resampler` |

## Known issues

One line each. The verification plan gives the figures and reasons in the sections concerned.

- Acquisition target not met: 19 of draws 0 to 39, 88 of 200 before the held timing, and the twin 126 of 200 (verification plan, Acquisition).
- The pull-in rate reads up to 60 ppm off on clean records, 95 ppm on symbols joined by straight lines and 163 ppm with noise in the model's count study, and the provisional rate up to 350 ppm, so `pull_range` and `pull_range_held` fail their 25 ppm check (known failures; the cubic interpolator's band-edge delay error as the fraction sweeps after v_p is the cause found, and a correction is studied in the verification plan, not built).
- The tracking reference carries the pull-in rate's error times each sub-block's distance from vector 0 (up to 0.09 symbol at 140 ppm on straight-line records); the limits on TARGET keep a quarter of a symbol for it and the detector's own errors, largest 0.18 symbol in the count study, and a reference from sub-block 0 alone, tried, slipped on acquisition draws.
- A held target walks back only to three eighths of a symbol from the centre, an eighth from either end and less than the quarter kept for TARGET; in the count study held records end up to 0.403 symbol from the centre, and all keep the count.
- A held record whose provisional rate is far off and that ends before its target has walked back within half a symbol of the start can still miss the count. The walk back acts on the measured handover phase, which reads 0.41 turn in acquisition draw 119 at -6 ppm, where the clock offset explains almost none of it (not studied).
- At exactly 8 and 1.25 samples per symbol the NCO clamp can drop the provisional correction while the rate still counts it (up to 38 ppm off in a model study, no test).
- The 64-QAM accuracy record does not lock in the block or the twin, so its accuracy is not measured.
- The single gradient engine for the short loop with the first stage adapting (design review row 40) is not built.
- The step of a held record to a stored tone reference for kept or loaded coefficients (design review row 41) is not built, so such records should clear HOLD.
- Acquisition from center taps fails when the records sample the symbol transitions: `cal_commit`'s records, which start half a symbol in, lock with HOLD set or clear only once the channel is delayed by half a symbol, and lock with neither on the undelayed channel.
- The records' stage limits exceed the specification's attempt budget of 5,400 vectors (`test_acq.BudgetTest`, an expected failure).
- The provisional rate is a single product of two sub-blocks, and its error over tone strength and noise has not been measured; no weakest tone is stated for the held pull-in.
- When a forced and an automatic commit fall within 96 vectors of one update, the RTL (latest commit's mode), the model (first commit) and the specification (any automatic commit) disagree on dropping its increments; no test reaches it.
- The controller and stage 0 drop stale decisions with a 2-bit count of record starts and commits, which four commits within about 15 vectors would wrap.
- The frequency unit's event fix relies on the adaptation engine's timing, which `foe_event_lag` asserts; a record tag on each event would not.
- The commit-timing tests sweep exact clocks, so a one-clock shift of the pipeline could let them pass without reaching the fault.
- `make synth` fails: the core and both builds miss the clock in the timing as a whole by up to 181.7 ps, on products of the MIMO filter, butterfly, resampler, adaptation engine and frequency unit (741 ends in the core), which meet it on the synthesis estimate and in their unit layouts. Products split over two registers would mend them and are not built. The start from X has not been run on a netlist since the gate testbench's INT_ENABLE mask was corrected.
- The timing as a whole takes the asynchronous reset nets as ideal, as synthesis leaves their trees to layout; the release of the reset is timed only in the unit layouts, each against its port delays.
- A record that starts while the previous record's pull-in passes run (within about 40 clocks of that record's pull-in end) lets those passes go on under its own settings: they meet its first lag pass and fire `pull_pass_one`, and can read past the last entry of the sub-block store, so `phase_o` is unknown for 4 clocks. The routed netlist of vn_ted_pull is therefore proved equal to its RTL only with that value taken as any value. `make -C dv/unit/resampler test-ted-follow` fails on it (known failure, outside `make test`); ending those passes at a record start is the mend, not made.
- Hold repair fills the glue units with buffers (20,948 of 29,323 cells in vn_adapt_cal, 84,966 of 167,855 in vn_adapt's own logic).
- `make pnr` has not been run as one plain command: its per-unit targets ran under make -j, and 52 of the 55 layouts predate the last change of the adaptation engine, which left their RTL as it was.
- The ingest gain stage saturates at 12 bits and exceeds its noise share by 0.0002 dB.
- The model's closed loops fall short of the twin by more than 0.3 dB (`test_loops.TwinTest`, an expected failure).
- One read skew of 400 (case 186, X) lies 0.226 symbol off, beyond the specification's 0.18.
- The short blind loop gains nothing at the present settings and its own engine costs 0.40 million cells.
- The alias-restart timeout rule has not been exercised by any twin run.
- The model's phase search slipped in scratch runs on 64-QAM at a residual frequency of 1.5e-3 to 2e-3 turn per symbol.
- The timing detector's sub-block sums keep adding after the pull-in, which costs power.
- The tone port is checked only in the resampler's unit testbench, and the 64-QAM data-aided reference only by the decision unit's logic.
- The frequency unit's testbench takes its expected values from a reference written by the unit's designer.
- An automatic initializing commit followed by a forced one on the next vector is reached by no test.
- The end of stage 0 can reach the sequencer as early as 6 clocks after the entry vector.
- A restart load taken with the entry vector is not shown in the CAL registers.
- The adaptation sequencer's long combinational chains are the first paths to look at if the engine stops meeting the clock.
- Repeated logic: the butterfly tap mask in both update paths and unused outputs of the short loop's sequencer.
- Updates come at most every 88 vectors, 96 vectors late, and the guard mirrors X filters 8 vectors old.
- The top-level adaptation tests check bit-exactness, not convergence.
- Stage 0's accuracy comes from twin runs with no clock offset, and no accuracy is stated for the tap readout.
- The coarse frequency alias restart is reached only by `acq_restart`.
- At exactly 1.25 and 8 samples per symbol only one sign of clock offset is tracked.
- A statistics clear takes 4,096 clocks, and one snapshot per record can run into the next.
- Synthesis warns of reads past the end of three arrays whose pointers wrap at the last entry.
- The RAM tiling follows least macro area.
- Five cover properties outside the plan had no hit in CI.
- With the same PRBS polynomial on X and Y the checker reports the lower of two verified hypotheses.
- Mutants M11 and M12 are killed only by one test each, M27 is waived and M20 was replaced.
