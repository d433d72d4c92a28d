# Vantaa-EQ

Vantaa-EQ is a dual-polarization coherent receiver equalizer and carrier-recovery block for a
modulation analyzer. Four real ADC tributaries (XI, XQ, YI, YQ) are unpacked, deskewed, cleared of
DC, normalized in gain and low-pass filtered, resampled to 2 samples per symbol by a Farrow
interpolator, filtered by a 4x4 real MIMO stage and a 2x2 complex butterfly, derotated in
frequency and phase by blind phase search, and leave as symbols and Gray-demapped decisions with
PRBS bit-error counts. It processes 8 samples per clock, 4 symbols per clock per polarization, at
one 400 MHz clock.

Two builds share one core:

| Build | Top module | File list | Data ports |
| --- | --- | --- | --- |
| Memory | `vn_eq_mem_top` | `rtl/vn_eq_mem.f` | 512-bit AXI4 master reads records and writes results |
| Stream | `vn_eq_stream_top` | `rtl/vn_eq_stream.f` | 512-bit AXI4-Stream in, 512-bit AXI4-Stream out |

Both have an AXI4-Lite register port and a level interrupt. The register map is in
`doc/interface.rst` and, for software, in `sw/vn_eq_regs.h`.

## Block diagram

```
 AXI4-Lite ──► vn_ctrl: registers, descriptor queue (8), sequencer, block commit, interrupts ──► irq_o
                 │ record and block-class settings, commit marker, soft reset
                 ▼
 AXI4 read  ┌─────────┐  ┌──────────────┐  ┌───────────┐  ┌──────┐  ┌───────────┐
 or stream ►│ rdma /  ├─►│ vn_ingest    ├─►│ resampler ├─►│ MIMO ├─►│ butterfly ├─┐
            │ sin     │  │ unpack       │  │ 256-sample│  │ 4x4  │  │ 2x2, 1 sps│ │
            └─────────┘  │ deskew ±64   │  │ buffer,   │  │ real │  └───────────┘ │
                         │ DC, gain     │  │ 32 Farrow │  └──────┘                │
                         │ anti-alias   │  │ NCO       │                          │
                         └──────▲───────┘  └───────────┘                          │
                                │ sample and output credits                       │
 AXI4 write ┌─────────┐  ┌──────┴──┐  ┌──────────────┐  ┌──────────────┐  ┌──────▼──────┐
 or stream ◄┤ wdma /  │◄─┤ output  │◄─┤ decide, Gray │◄─┤ phase search │◄─┤ frequency   │
            │ sout    │  │ queue   │  │ PRBS BER     │  │ 32 lanes     │  │ derotation  │
            └─────────┘  └─────────┘  └──────────────┘  └──────────────┘  └─────────────┘
```

Nothing after ingest stalls. Ingest issues a beat only against sample credits for the resampler
buffer and output credits for the output queue, so every vector in flight has room waiting at the
output.

## Features

Built and checked at the top level of both builds against the bit-exact reference model:

- AXI4-Lite register file with shadow, pending and active block-class sets, an 8-entry descriptor
  queue that copies the record-class settings at push, block commit on a vector boundary with the
  effective vector index readable, soft reset that drains every bus, and level interrupts.
- Memory build: 512-bit AXI4 reads in 16-beat bursts with up to 16 outstanding, a 256-beat
  landing buffer, and writes of symbols and decisions to two regions with byte-exact partial
  ends. SLVERR and DECERR end a record's input and halt the queue, BRESP errors mark the record.
- Stream build: AXI4-Stream in with framing by TLAST and the descriptor length, discard of a
  packet cut by a soft reset, and AXI4-Stream out with one vector per beat and flags in TUSER.
- Ingest: 8- and 16-bit unpacking of 6 to 10 significant bits, per-tributary deskew of -64 to
  +64 samples, DC removal and gain normalization in sample time, and a linear-phase anti-alias
  filter chosen by the oversampling ratio, issued against sample and output credits.
- Resampler: 256-sample buffer per tributary, 32 cubic interpolators, 32-bit NCO for 1.25 to 8
  samples per symbol, flush vectors and the valid-sample count on the last vector.
- 4x4 real MIMO filter (1 to 15 taps) and 2x2 complex butterfly (3 to 31 taps, three-multiplier
  products), host coefficients, tap counts switched by commit on a vector boundary.
- Frequency derotation with a fixed frequency word, and blind phase search with 8 to 64 test
  phases (64 at half rate), windows of 9 to 65 symbols, unwrap and cycle-slip flags.
- Gray demapping of QPSK, 16- and 64-QAM, PRBS 7, 15, 23 and 31 checking with self-synchronization
  over 16 hypotheses, and 48-bit counters.

The timing loop, the frequency estimator and the adaptation engine run open or are absent in this
release, and the statistics unit is not built (see Known issues).

## Documents

| Document | Content |
| --- | --- |
| `doc/interface.rst` | Ports, registers, record lifecycle, layouts and the arithmetic of every unit |
| `doc/design_review.rst` | Faults found in the plan, their fixes and the tests that cover them |
| `doc/verification.rst` | Test plan |
| `doc/model.rst` | Reference model and case-file formats |
| `doc/formal.rst` | Formal properties and results |
| `syn/README.rst` | Constraints |
| `tools/README.rst` | The flow's tools, their versions and the steps each runs |

## Running

The test command, run by CI on a clean clone, is:

```
make -j6 lint elab && make -j6 test && make throughput formal mutants
```

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on both builds. Waivers are in `rtl/lint/waivers.vlt` and beside the lines they cover, each with its reason. |
| `make elab` | Synthesis lint of both builds: no latch, combinational loop, undriven or multiply driven net |
| `make test` | Model self-tests, the resampler and phase-search testbenches, and 29 top-level tests under Verilator and again under the simulator (listed in `doc/verification.rst`) |
| `make mutants` | The mutant table's rows for units whose own tests pass, each fault on a copy of the tree (`dv/mutants/`) |
| `make throughput` | The throughput run (memory build, one million symbols) |
| `make formal` | Formal proofs |
| `make synth` | Synthesis of every unit and of both builds at the ASAP7 slow corner |

Build products go to `build/`. The tools and the commands for them are described in `tools/`.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Throughput, memory build, 1,000,000 symbols, 2 samples per symbol, 8-bit samples, 200-clock read latency, 10% of R and W beats stalled | at least 3.8 symbols per clock per polarization | 3.99 (1,000,000 symbols in 250,496 clocks, results bit-exact with the model) | `make throughput` |
| Setup slack at the ASAP7 slow corner, 2,500 ps clock, layout estimate of the synthesis tool | 0 ps or more | 9.2 ps (memory build), 34.9 ps (stream build), every unit positive | `make synth` |
| Cells of the full-size memory build | | 2.79 million, 0.427 mm2 | `make synth` |
| In-band SNR at 8 samples per symbol, 64-QAM, 24 dB channel SNR with white receiver noise | within 1 dB of 24 dB | 24.04 dB (X), 24.09 dB (Y); 18.03 dB with the anti-alias filter bypassed | `make test-model` |
| Output SNR of the model and its double-precision twin, clean 16-QAM at 18 dB, center taps, loops open | | 14.99 dB and 15.01 dB (X) | `make test-model` |
| Formal proofs (read DMA, resampler buffer, FIFO, commit) | all pass | 11 of 11 tasks pass | `make formal` |
| Mutants of the resampler and the phase search, against their own testbenches | every one killed | 6 of 6 killed | `make mutants` |

The synthesis slack is the tool's estimate after placement-aware buffering. The same netlists
timed with ideal clocks and no buffering show negative slack (down to -360 ps) on registers that
fan out to many multipliers, which layout must buffer or the RTL must duplicate.

## Known issues

Each line is a feature not yet built, a target not yet measured or a weakness found so far.

- The closed timing loop is not built. The resampler runs at the fixed step of the record's
  ratio, so a sample-clock offset is not tracked. The planned detector (Godard type, phase of the
  determinant of the 2x2 timing-tone matrix) is specified but not built.
- The frequency-offset estimator is not built. Derotation uses the fixed frequency word only.
- The adaptation engine (CMA, radius-directed and decision-directed LMS, singularity guard,
  first-stage error mapping, coefficient readout) is not built. Coefficients come from the host
  or from center-tap initialization.
- The statistics unit (EVM and SNR accumulators, constellation histograms, snapshot buffer) is not
  built.
- Registers of the missing units read as zero: TIMING_STEP, TIMING_INTEG, FOE_EST, ADAPT_STATUS,
  ADAPT_UPDATES, ADAPT_DET, every STATS register and STATS_STATUS, the MIMO_COEF_RD and
  BFLY_COEF_RD readout windows, and the SNAP and HIST windows (which must answer SLVERR while
  capturing or counting once statistics exist). Interrupt status bits 16 to 23 are never set.
- The accuracy target (0.3 dB against the double-precision twin under the full impairment set)
  and the acquisition target (196 of 200 cases locked within 100,000 symbols) need the adaptation
  engine and the closed loops, and are not measured.
- Line and branch coverage is not measured yet.
- Layout, routing and equivalence checking of the netlists have not been run. Hold timing and
  the fast corner are not checked.
- The phase search quantizes its distances to floor(e^2 / 64), which is zero for errors under 8
  and leaves ties that go to the lowest test phase. On clean QPSK with a small constant phase the
  estimate can sit several degrees off. The accuracy target will show whether this matters.
- With the same PRBS polynomial on X and Y the hypotheses with and without polarization swap
  both verify, and the checker reports the lower one.
- The phase search keeps its window history in flops (about 92,000 bits) rather than a RAM.
- Only the mutant rows of the resampler and the phase search run in CI. The other 24 rows were
  run once under the simulator against the top-level tests named in the table: 14 were killed
  (M20 only by an elaboration check, which is closer to a build failure than a kill), M06 was not
  applied because its line had moved, and 9 survived: M07 (write DMA clear on start), M08 (RAM
  wrapper assertion reset), M09 (butterfly coefficient shadow byte write), M11 (butterfly
  readout window range), M12 (stream input stop), M18 (PRBS block error sum), M21 (PRBS triple
  count), M22 (negative saturation of the DC estimate) and M27 (ingest record-start flag reset
  value). Each survivor still needs a test that kills it or a proof that it is equivalent, so
  these rows have not joined CI.
