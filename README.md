# Vantaa-EQ

Vantaa-EQ is a dual-polarization coherent receiver equalizer and carrier-recovery block for a
modulation analyzer. Four real ADC tributaries (XI, XQ, YI, YQ) are unpacked, deskewed, cleared of
DC, normalized in gain and low-pass filtered, resampled to 2 samples per symbol by a Farrow
interpolator under a closed timing loop, filtered by a 4x4 real MIMO stage and a 2x2 complex
butterfly that adapt by CMA, radius-directed and decision-directed LMS, derotated in frequency by a
closed estimator and in phase by blind phase search, and leave as symbols and Gray-demapped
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
  filter chosen by the oversampling ratio, issued against sample and output credits.
- Resampler: 256-sample buffer per tributary, 32 cubic interpolators, 32-bit NCO for 1.25 to 8
  samples per symbol, flush vectors and the valid-sample count on the last vector. The timing loop
  takes its error from the phase of the determinant of the 2x2 timing-tone matrix (Godard type,
  insensitive to polarization rotation and differential group delay), with a second-order loop
  filter, a clamp that also sets the output credits, and corrections applied 32 vectors later.
- 4x4 real MIMO filter (1 to 15 taps) and 2x2 complex butterfly (3 to 31 taps, three-multiplier
  products), host or center-tap coefficients, tap counts switched by commit on a vector boundary.
- Adaptation engine: CMA, radius-directed (16- and 64-QAM) and decision-directed errors, the last
  formed after the phase search and rotated back into the butterfly frame, in a mode sequence by
  update counts or forced by the host. Delayed LMS from one symbol per polarization per vector,
  summed over at least 88 vectors and applied 96 vectors later. The first stage adapts from the
  butterfly error mapped back through the conjugate transpose of the butterfly center taps, or is
  frozen. A singularity guard mirrors the X filters into the Y filters for the first updates, a
  center-tap determinant monitor raises an interrupt, and a coefficient snapshot is readable by the
  host while the record runs.
- Frequency estimator: differential fourth power over the QPSK-like rings, both polarizations,
  range plus or minus one eighth of the baud rate, closing into the 4-phase derotation NCO 24
  vectors later.
- Blind phase search with 8 to 64 test phases (64 at half rate), windows of 9 to 65 symbols,
  exact squared distances, window history in RAM, unwrap and cycle-slip flags.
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

A run of `.ci/run` on a clean clone with an empty HOME took 36 minutes on an 8-core machine (50
minutes while other jobs loaded it). The command before, which built a second pair of Verilator
models for coverage and ran the mutant rows one at a time, took 81 to 100 minutes.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on both builds. Waivers are in `rtl/lint/waivers.vlt` and beside the lines they cover, each with its reason. |
| `make elab` | Synthesis lint of both builds: no latch, combinational loop, undriven or multiply driven net |
| `make test` | Model self-tests, the unit testbenches (resampler, phase search, adaptation engine and its gradients, carry-select adder), and 57 top-level tests under Verilator and again under the simulator (listed in `doc/verification.rst`) |
| `make throughput` | The throughput run (memory build, one million symbols), with the loops open and again with both loops closed |
| `make formal` | Formal proofs, then every proof's properties as concurrent assertions in a random simulation of the same wrapper (`make formal-sim`) |
| `make mutants` | Every row of the mutant table, each fault on a copy of the tree (`dv/mutants/`), four rows at a time (`MUTANT_JOBS`) |
| `make coverage` | Line and branch coverage of the RTL, merged from the data that each top-level test writes under Verilator in `make test` (the Verilator models count coverage), against 90%, with exclusions and their reasons in `dv/coverage_exclusions.txt` (none so far). A listed test that left no data fails it. |
| `make synth` | Synthesis of every unit and of both builds at the ASAP7 slow corner |
| `make accuracy` | The two accuracy records through the memory build, checked against the model, and their output SNR against the double-precision twin (outside CI) |
| `make acquisition` | Seeded random acquisition cases through the memory build, each checked against the model, with the misses listed: 4 by default, `ACQ_CASES=200` for the full set (outside CI) |
| `make acquisition-twin` | The staged acquisition of the double-precision twin over the same draws, `ACQ_CASES=200 ACQ_JOBS=2` for the full set (outside CI) |
| `make timing-twin` | The timing pull-in of the twin over the front end of the same draws (outside CI) |
| `make pnr` | Layout of every unit in `syn/layout/units.txt` and its summary; `make pnr-<unit>` for one (outside CI) |
| `make pnr-equiv` | Equivalence of every routed netlist with its RTL; `make pnr-equiv-<unit>` for one (outside CI) |
| `make gate` | The top-level test `short_records` and the start from X on the synthesized netlist of each build (outside CI) |

Build products go to `build/`. The tools and the commands for them are described in `tools/`.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Throughput, memory build, 1,000,000 symbols, 2 samples per symbol, 8-bit samples, 200-clock read latency, 10% of R and W beats stalled | at least 3.8 symbols per clock per polarization | 3.99 with the loops open and 3.99 with the timing and frequency loops closed (1,000,000 symbols in 250,496 clocks each, results bit-exact with the model) | `make throughput` |
| Accuracy: output SNR against the double-precision twin, 16-QAM at 18 dB and 64-QAM at 24 dB with the full impairment set | within 0.3 dB | Not met. 16-QAM: 0.32 dB below the twin (13.95 / 14.53 dB against 14.26 / 14.72 dB, X / Y, over the 4,516 symbols after the lock at symbol 58,396 of 64,000). 64-QAM: no PRBS lock held to the record's end, in the RTL or in the twin. The RTL output is bit-exact with the model on both records. | `make accuracy` |
| Acquisition: seeded random polarization states and impairment sets locked within 100,000 symbols from center taps | at least 196 of 200 | Not met: 30 of 200 with the settings of the accuracy records (30 of the 100 16-QAM cases, none of the 64-QAM cases), 4 of 200 with the earlier settings; the full set takes about an hour with `ACQ_JOBS=3` | `make acquisition ACQ_CASES=200` |
| Acquisition of the same 200 draws by the staged sequence in the double-precision twin (not yet in the block) | at least 196 of 200 | Not met: 97 of 200 (16-QAM 89 of 100, 64-QAM 8 of 100) | `make acquisition-twin ACQ_CASES=200 ACQ_JOBS=2` |
| Symbol count within one of samples divided by the ratio, over the front end of the 200 acquisition draws, with the timing pull-in of the twin (not yet in the block) | 200 of 200 | 200 of 200, worst 0.544 symbol, no slip (the block's present loop misses 79 of 200 on the same front end) | `make timing-twin ACQ_CASES=200 ACQ_JOBS=2` |
| Setup slack at the ASAP7 slow corner, 2,500 ps clock, layout estimate of the synthesis tool, measured before the port delays moved to a virtual clock (see Layout) | 0 ps or more | memory build 12.3 ps (butterfly adder tree), stream build 50.8 ps (butterfly gradient products); every unit synthesized alone meets it, the least being the adaptation engine with 3.1 ps and the resampler with 6.4 ps | `make synth` |
| Cells of the full-size builds | | memory build 3.37 million (0.495 million registers), 0.691 mm2; stream build 3.28 million (0.479 million registers), 0.667 mm2 | `make synth` |
| In-band SNR at 8 samples per symbol, 64-QAM, 24 dB channel SNR with white receiver noise | within 1 dB of 24 dB | 24.04 dB (X), 24.09 dB (Y); 18.03 dB with the anti-alias filter bypassed | `make test-model` |
| Loss of the phase-search distance quantization against the unquantized twin, QPSK, 16-QAM at 18 dB, 64-QAM at 24 dB | at most 0.1 dB (asserted) | at most 0.04 dB | `make test-model` |
| Loss of the closed timing and frequency loops of the model against the twin | at most 0.3 dB (asserted) | at most 0.1 dB | `make test-model` |
| Output SNR of the model and its twin with CMA adaptation from center taps (X / Y) | within 0.3 dB | 16.57 / 16.42 dB against 16.56 / 16.42 dB | `make test-model` |
| Formal proofs (read DMA, resampler buffer, FIFO, commit, descriptor queue, AXI4-Lite slave, output-queue credits, write DMA) | all pass | 19 of 19 tasks pass; the same properties as concurrent assertions in 8 random simulations of the proof wrappers, every cover point reached | `make formal` |
| Routed netlist proved equal to its RTL | every laid-out unit | 9 proved (vn_sout, vn_deskew, vn_outq, vn_sin, vn_rdma, vn_dcgain, vn_decide, vn_wdma, vn_ctrl); vn_foe without an answer after 1,320 s; the datapath submodules not run | `make pnr-equiv-<unit>` |
| Synthesized netlist of each build (full size), top-level test `short_records` without the bound monitors | pass | pass on both builds, 12 records each bit-exact with the model | `make gate-test-mem`, `make gate-test-stream` |
| Synthesized netlist of each build started from X: every ready, valid, response and interrupt output known after reset | pass | pass on both builds, 72 clocks through 4 writes and 7 reads | `make gate-xstart-mem`, `make gate-xstart-stream` |
| Line and branch coverage of the RTL over the 57 top-level tests, both builds | 90% of lines and of branches | 98.0% of 4,833 lines, 97.5% of 5,309 branches | `make coverage` |
| Mutant table, 30 one-line faults, each on a copy of the tree | every row killed or proved equivalent, at most two waived | 27 killed, 2 proved equivalent (M06, M08), 1 waived (M27) | `make mutants` |

## Layout

`make pnr` synthesizes each unit of `syn/layout/units.txt` for layout and places and routes it
with the OpenROAD flow scripts on ASAP7, from one configuration (`syn/layout/config.mk`) and one
SDC (`syn/vn_eq.sdc`), and reads the reports into `build/pnr/summary.txt`. The builds are laid out
unit by unit, because each is over 3 million cells. The control and bus units, the frequency unit,
the decision unit and the statistics unit are laid out whole. The resampler, MIMO filter,
butterfly, adaptation engine, phase search and ingest are laid out by their submodules, each at its
default parameters, because they have no size parameters. A unit passes with every net routed, no
router DRC violation, and no negative setup or hold slack at the slow (WC) and fast (BC) corner at
2,500 ps. Cells include the buffers that layout adds. Slack is in picoseconds, area in um2.

| Unit or submodule | Cells | Area | Setup WC | Hold WC | Setup BC | Hold BC | Result |
| --- | ---: | ---: | ---: | ---: | ---: | ---: | --- |
| vn_outq | 23,710 | 6,851 | 618.7 | 64.2 | 1,043.8 | 23.6 | pass |
| vn_sout | 2,698 | 291 | 371.2 | 59.8 | 409.3 | 29.9 | pass |
| vn_sin | 11,058 | 1,273 | 307.4 | 62.7 | 376.6 | 29.7 | pass |
| vn_rdma | 42,307 | 11,114 | 278.7 | 48.2 | 781.9 | 22.6 | pass |
| vn_wdma | 88,315 | 17,182 | 430.5 | 37.1 | 815.3 | 20.1 | pass |
| vn_ctrl | 90,007 | 11,402 | 193.3 | 49.6 | 773.1 | 26.9 | pass |
| vn_decide | 37,919 | 4,718 | 290.7 | 30.7 | 815.5 | 25.0 | pass |
| vn_foe | 95,175 | 12,462 | 322.2 | 40.5 | 1,039.4 | 17.3 | pass |
| vn_stats | 31,772 | 123,450 | 275.9 | 38.0 | 363.7 | 17.0 | pass |
| vn_deskew (ingest) | 48,609 | 6,152 | 700.0 | 36.7 | 1,002.0 | 28.1 | pass |
| vn_dcgain (ingest) | 59,901 | 7,894 | 97.2 | 37.3 | 251.0 | 26.2 | pass |
| vn_farrow (resampler, 32 instances) | 4,027 | 512 | 280.4 | 32.7 | 1,020.1 | 27.5 | pass |
| vn_rs_nco (resampler) | 15,109 | 1,775 | 450.6 | 44.6 | 906.2 | 28.1 | pass |
| vn_rs_loop (resampler) | 2,722 | 331 | 4.0 | 46.4 | 231.0 | 29.6 | pass |
| vn_atan (timing detector) | 2,917 | 388 | 336.9 | 39.1 | 874.4 | 29.6 | pass |
| vn_add_tree (MIMO, butterfly) | 505 | 62 | 349.7 | 56.6 | 900.9 | 30.2 | pass |
| vn_side_delay (MIMO, butterfly) | 100 | 11 | 270.0 | 124.7 | 357.7 | 30.5 | pass |
| vn_fifo_flop | 999 | 113 | 987.3 | 62.0 | 1,189.3 | 30.2 | pass |
| vn_bps_argmin (phase search, 8 instances) | 5,374 | 567 | 302.6 | 49.9 | 853.6 | 28.3 | pass |
| vn_bps_unwrap (phase search) | 326 | 38 | 546.6 | 60.0 | 1,004.9 | 31.0 | pass |
| vn_carrier_rot (8 instances) | 2,962 | 396 | 523.6 | 40.8 | 1,094.3 | 29.3 | pass |
| vn_adapt_seq | 1,769 | 216 | 294.0 | 34.8 | 866.5 | 29.9 | pass |
| vn_adapt_ctap | 7,557 | 964 | 339.8 | 54.0 | 971.7 | 25.0 | pass |
| vn_adapt_sched | 60,250 | 5,658 | 51.7 | 39.9 | 194.7 | 28.2 | pass |
| vn_adapt_snap | 75,015 | 8,273 | 84.9 | 45.4 | 682.9 | 27.9 | pass |
| vn_adapt_err | 36,622 | 4,432 | 133.3 | 53.1 | 248.1 | 27.0 | pass |
| vn_adapt_grad_scale (2 instances) | 18,534 | 2,219 | 125.0 | 35.2 | 737.5 | 28.5 | pass |
| vn_adapt_hist (2 instances) | 11,102 | 4,603 | 858.4 | 30.9 | 1,128.1 | 12.3 | pass |
| vn_stats_acc (statistics) | 15,687 | 2,143 | 292.6 | 44.8 | 851.3 | 27.4 | pass |
| vn_stats_sum (statistics, 6 instances) | 641 | 85 | 92.9 | 37.9 | 747.4 | 29.6 | pass |

Each row was measured with `make pnr-<unit>` and read with `make pnr-summary`. The rows of
vn_outq, vn_sout, vn_sin, vn_stats, vn_rs_loop and vn_adapt_hist come from the present
configuration, which times each corner in a mode of its own and places the macros of
vn_adapt_hist in rows with pin channels. The other rows come from the configuration before,
which timed both corners in one mode, and have not been rerun. Not laid out yet,
because each is over 40,000 cells at its only size and has no submodule to split on: the
anti-alias filter `vn_aaf` (207,000 cells), the phase-search distance lanes `vn_bps_dist` and window
`vn_bps_window`, the adaptation engine's gradient engines `vn_adapt_grad_bfly`, `vn_adapt_grad_mimo`
and `vn_adapt_grad_drain`, the resampler buffer `vn_rs_buffer` and timing detector `vn_ted`, and the
product arrays of `vn_mimo` and `vn_butterfly` themselves. `make pnr` therefore does not pass yet.

## Known issues

Each line is a target not met, a check not run or a weakness found so far.

- Accuracy and acquisition targets are not met. With PRBS data each QAM symbol is tied by the
  PRBS recursion to symbols a few places earlier, which leaves the CMA cost nearly flat over a
  31-tap butterfly, and the frequency loop runs away while CMA wanders. The accuracy and
  acquisition records therefore acquire with 9 or 7 butterfly taps and close the frequency loop by
  a commit at vector 4,096. The 16-QAM accuracy record then locks and falls 0.32 dB short of the
  twin over the 4,516 symbols left after its lock, against 0.3 dB allowed, and loses its lock again
  when the record runs on to 100,000 symbols. The 64-QAM record locks in neither the block nor the
  twin, and 30 of the 200 acquisition cases lock, every one of them 16-QAM (4 of 200 with the
  earlier settings).
  The twin fails the same way, so the algorithms, not the fixed-point arithmetic, limit it. These
  settings were chosen by the test, not by the specification.
- The staged acquisition (blind, frequency acquisition, decision-directed, data-aided, with
  restarts) exists only in the double-precision twin, and there it locks 97 of the 200 draws (8 of
  the 100 64-QAM draws). The first stage sets the pace of the blind stage, so only its center taps
  within each polarization adapt while blind. Decision-directed adaptation does not converge from
  the eye that 64-QAM reaches under CMA, and neither the CMA nor the radius dispersion tells an
  open eye from a closed one, so every stage ends on its update limit. The specification, the model and the RTL keep the
  count-driven mode sequence until a sequence meets the target in the twin.
- The power-of-two scaling of each symbol pair in the frequency estimator (specified and built)
  makes a pair's weight depend on its angle and biases the estimate (-0.0743 read for -0.062 of
  the symbol rate on 16-QAM at 18 dB in the twin). The twin's study sums at a fixed scale.
- With the timing loop still acquiring, a record can end 1 to 31 symbols away from samples in
  divided by the channel's sampled ratio, in the model and the RTL alike, and the model comparison
  then fails on the count alone. The specification does not say what the count invariant allows
  during acquisition. The feed-forward pull-in of the twin (tones per tributary, rate from lag
  products, a target half a symbol after the start) keeps the count within one on all 200 draws,
  but it is not yet specified, modelled or built.
- No accuracy is specified for skew and imbalance derived from the first-stage taps, so the
  readout is compared with the model only, not with the channel generator's skew and imbalance.
- Adaptation updates come at most every 88 vectors and apply 96 vectors late, because the engine
  holds one set of increments at a time. The center taps used by the first-stage mapping and the
  determinant monitor are captured every 64 vectors, and the guard mirrors the X filters as they
  stood 8 vectors before the update, so a host load of the X filters inside those 8 vectors is
  mirrored only at the next guarded update. A snapshot request that sees no further data vector
  of its record waits for the next record.
- The top-level adaptation tests check bit-exactness, not convergence. In their short records the
  64-QAM radius-directed and the 16-QAM decision-directed cases do not reach PRBS lock.
- The frequency loop is slow and noisy on QAM: 64-QAM needs about 4,000 vectors to settle at a
  gain shift of 8, and the settled frequency moves by 1e-3 to 4e-3 turn per symbol at shifts of 6
  to 8, which makes the phase search slip. It is clean with a preset frequency and a shift of 10 or
  more, and unstable below 5. QPSK started near minus one eighth of the baud rate can settle a
  quarter turn away, which the phase search cannot see.
- At exactly 1.25 and 8 samples per symbol the timing step can only move inwards, so only one sign
  of sample-clock offset is tracked there. The tracking range is the clamp divided by the step
  (244 ppm at 2 samples per symbol with the largest clamp).
- A statistics clear takes 4,096 clocks, and symbols that arrive meanwhile are not counted. At most
  one snapshot capture starts per record, and one that runs past the record end continues into the
  next record. The power accumulators round once per vector, in units of 16 LSB squared.
- Both builds meet the clock on the layout estimate, which counts the buffers that layout will
  add, but not by much (12.3 ps in the memory build). Their netlists timed with ideal clocks and
  no buffering show -2,827 ps (memory build) and -2,831 ps (stream build) on the read address of
  the adaptation engine's butterfly history RAM, one unbuffered net into the address pins of 28
  macros. Synthesis still reports 28 nets that drive many register pins, the largest 274 pins in
  the phase search's distance lanes, and leaves their buffers to layout. Units alone show negative
  netlist slack in the phase search (-2,391 ps, lane inputs into the rotation products), the write
  DMA (-1,370 ps, buffer read into its output stage), the MIMO filter (-218 ps, window into the
  products), the butterfly (-256 ps, adder tree), the ingest (-188 ps, settings into the gain
  products), the statistics unit (-185 ps, the error square), the frequency unit (-168 ps, the
  arctangent) and the resampler (-142 ps, the interpolator fraction into its products). A version
  of the MIMO filter that registers its host coefficients on entry removed its -218 ps path but
  missed the estimate by 14 ps in its adder tree, so it was not taken.
- Layout (see Layout) passes all 30 units and submodules laid out so far, but 24 of them were
  laid out with the configuration before the per-corner timing modes and have not been rerun, so
  `make pnr` as a whole has not run. Ten modules over 40,000 cells are not laid out, among them
  the phase-search window with its 192 register-file macros, which will need macro rows like
  those of the adaptation engine's history RAM. The resampler loop alone meets setup by only
  4.0 ps on a path from port to port, which inside the resampler runs from one NCO register to the
  next.
- Equivalence of the routed netlists is proved for 9 units. The frequency unit's proof gave no
  answer within the 1,320 s it ran, and the datapath submodules and the units laid out again have
  not been checked. The gate-level netlists were synthesized before the last change of the
  sequencer (an assertion, which synthesis drops) and, for the memory build, before the port
  delays moved to a virtual clock.
- The port delays of `syn/vn_eq.sdc` now refer to a virtual clock that layout aligns with the
  clock tree. `make synth` has not been run since, so its figures above come from the constraints
  before. Hold repair in layout adds many buffers (10% to 43% of the routed cells of the
  control and bus units, 4,659 in vn_sin), because the 50 ps clock uncertainty also applies to
  hold.
- The RAM tiling follows least macro area, which gives 38 small macros for each write-DMA buffer
  and 192 register files for the phase-search window, and layout may prefer fewer, larger tiles.
- Coverage counts lines and branches as Verilator defines them. The cover points of a test plan
  are not collected, and the per-file figures (`build/cov/report.txt`) show the lowest coverage in
  the adder tree (64% of lines), the arctangent (83%) and the stream input (87%).
- With the same PRBS polynomial on X and Y the hypotheses with and without polarization swap
  both verify, and the checker reports the lower one.
- Mutant M12 (stream input stop) is killed only by the stream-input unit testbench, because no
  top-level stream test drives a stop. M11 is killed only by the response time of a refused
  readout word. M27 is waived with the reason given in `dv/mutants/waivers.tsv`. M20 left the
  table because its copy does not elaborate, and M31 was drawn in its place.
