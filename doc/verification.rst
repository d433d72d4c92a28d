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
       monitor counts the bytes that ingest takes in each record.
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
  oversampling ratio, within one. A record cut short counts the samples that entered ingest.
- Every record writes exactly the first 8 T bytes of its symbol region and 2 T bytes of its
  decision region, without a hole, and nothing else is written while it runs. In the stream
  build every record is one packet whose first beat alone has TUSER.SOR, whose TLAST beat has
  TUSER.EOR, and whose TKEEP has the slot pattern.
- REC_STATUS, REC_COUNT and the INT_STATUS bits of every record are as expected, ``irq_o`` is high
  while an enabled status bit is set, and the bytes that entered ingest match the expected input
  length and error flag.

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
     - Reset value and access type of every register word, sampled window words, byte strobes,
       the coefficient windows with their SLVERR words, 33 unmapped addresses, each write order,
       reads overlapping writes, refused pushes with every PUSH_STATUS cause, refused commits
       with each COMMIT_STATUS cause, a direct commit, and ``irq_o`` following enable and clear.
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
     - Design review 3 and 4, second review case 3
   * - ``commit_srst``
     - both
     - A commit placed with BLOCK_LOG2 0 and a soft reset written as soon as COMMIT_LAUNCHED is
       seen. COMMIT_ABORT must be set, the active set must be the old one and the pending set the
       aborted one. The record then runs without a new commit and is checked against the model
       with the active set read back.
     - Design review 4
   * - ``queue8``
     - both
     - Eight records pushed back to back with different ratios, packings, sample widths,
       deskews, DC and gain settings, formats and polynomials, while the host keeps rewriting
       the record-class shadow and staging registers.
     - Design review 6
   * - ``taps_commit``
     - both
     - Tap counts changed in mid-record by a commit, once with a coefficient load, checked at the
       COMMIT_VIDX read back.
     - Tap count changed mid-record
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
   * - ``mem_slverr``
     - memory
     - SLVERR on beat 37 of a record with bursts outstanding at 180 to 240 clocks of latency, and
       on the third beat of an 8 samples per symbol record. RD_ERR, the halted queue with a
       record waiting, and the resume after the host clears RD_ERR.
     - SLVERR mid-burst, second review case 2
   * - ``mem_decerr``
     - memory
     - The same with DECERR, the first on a record's first beat.
     - Second review case 2
   * - ``mem_bresp``
     - memory
     - SLVERR on a write burst of the symbol region: WR_ERR, the input stopped early, the record
       completed and checked for the input that entered ingest, the halted queue and the resume.
     - BRESP error
   * - ``stream_gaps``
     - stream
     - Three records with TVALID gaps and TREADY backpressure.
     - Stream flow control
   * - ``stream_tlast``
     - stream
     - An early TLAST and a late TLAST (five beats past the length), each followed by a good
       packet checked against its own descriptor, with LEN_ERR on the two framed records only.
     - Design review 3
   * - ``ratios``
     - memory
     - Records at 1.25, 2, 3.3 and 8 samples per symbol, ratios next to both ends of the range so
       the NCO wraps at both extremes, and short records, every unit output compared.
     - Resampler, anti-alias filter
   * - ``packing``
     - memory
     - 8- and 16-bit packing with 6 to 10 significant bits and partial last beats.
     - Unpacking
   * - ``deskew``
     - memory
     - Deskew at -64 and +64 and mixed values per tributary.
     - Deskew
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
   * - ``cycle_slip``
     - memory
     - Phase steps that force cycle slips, loss of lock and a PRBS resync.
     - Cycle slip at a window edge
   * - ``throughput``
     - memory
     - One million symbols at 2 samples per symbol with 8-bit samples, 200 clocks of read latency
       and 10 % of R and W beats stalled. It prints symbols per clock per polarization, counted
       from the push to REC_COUNT, and fails below 3.8.
     - Throughput target, design review 1 and 8

Cover points
------------

Every test prints, at its end, the peak number of read and write bursts outstanding, the read and
write error responses sent, the W beats that arrived before their address, the stalled R and W
beats, the input gaps and stalled output beats, and the records checked. Over a full run these
must show: a read burst taken with 16 outstanding, a read error beat with other bursts
outstanding, a W beat before its AW, a write error response, an input gap and a stalled output
beat. The register and reset tests cover a refused push and a refused commit of each cause,
COMMIT_ABORT, and commits applied between records and inside a record, and ``short_records``
covers a record of one input sample. The counts are read from the logs. They are not yet
collected into a coverage report.

Running
-------

``make test-verilator`` builds both tops under Verilator and runs every test, and ``make
test-sim`` runs them under the simulator. ``make test-NAME-BUILD`` runs one test under Verilator
(for example ``make test-soft_reset-stream``) and ``make test-sim-NAME-BUILD`` under the
simulator. ``make throughput`` runs the throughput test, which is kept out of ``make test-verilator`` because
it takes several minutes; CI runs it as a target of its own. ``SEED`` sets the seed of the testbench and of the random initial state.
Each run leaves its case, logs and results in ``build/tb/verilator/NAME-BUILD`` or
``build/tb/sim/NAME-BUILD``.

A test whose behaviour the design does not meet yet stays in the list and is named, with a reason,
in ``dv/tests/known_failures.txt``. It is then reported but does not fail the run. A listed test
that passes is reported so that its line can be removed.
