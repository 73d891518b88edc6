Coriander-FRB known issues
==========================

Each entry gives an issue and its reason. The tests that fail in the current
tree are listed, with their reasons, in ``dv/known_failures.txt``, which the
test run reads.

Not built yet
-------------

* Formal proofs. No proof has been set up yet. The pin properties (no pin on
  the writer's current or reserved segment, no write to a pinned segment, pins
  within quota) run only as concurrent assertions in simulation.
* Coverage run. No line or branch coverage has been measured.
* Layout, equivalence of the routed netlists and the gate-level test. They run
  for a release only.

Design shortfalls
-----------------

* A fetch-bound job of more than 32 channels can take slightly longer than
  admission charges. Its 12 reads of 8 beats take about 110 clocks each at
  100 clocks of memory latency (the latency, the 8 beats and the request
  pipeline), so the fetch sustains about 0.87 beats per clock, while the
  charge of 9 clocks per row tile of 32 channels assumes 0.89. In ``dedisp``
  seed 19 (N_DM = 1, C = 128, a random delay table, largest delay 4,009) the
  engine takes 9,884 clocks per block from the first grant against 9,828
  charged. Instances of 16 or 32 channels fetch up to 16 beats a burst and
  are not affected. In ``dedisp`` seeds 4 and 13 the fetch-heavy case
  (N_DM = 1, a delay of 4,095, C = 16) takes 1,063 and 1,028 engine clocks
  per block against the 1,228 charged, which the test checks. It took 1,381
  and 1,365 before the next job's fetch overlapped the current job.
* At the top level the restart that a mode change causes reaches the detector
  a few clocks after the last old-mode frame, before that frame's sample has
  left the detector, so the last sample of the old mode is cut. The detector
  test shows the sample passed on in full when the detector ends the stream at
  the epoch change by itself.
* The engine loads its own copy of the DM grid a clock or two before it
  grants a block's first job, and the boxcar stage takes the grid in the clock
  after the grant. A DM-grid commit that becomes active within those clocks
  makes the boxcar stage clear the history one block before the engine
  changes the grid.
* After a restart the boxcar stage starts no DM of any instance until the DM
  in progress has been drained and every row it took before the restart has
  left its pipeline, about 20 clocks after that DM's last row.
* The boxcar stage takes about 25 clocks per DM trial (16 data beats and
  9 record clocks), 64% of the planned 16 samples per clock, so very small
  jobs can hold the engine back.
* The FFT stores about 1.03 Mbit at M = 4,096 for both polarizations, against
  0.75 Mbit estimated when it was planned. No requirement sets this figure, so
  only the area estimate is exceeded.
* A pin walk reads every slot from the oldest one the ring can hold, so a
  walk over a full 1,024-segment ring takes about 1,024 clocks before it
  reaches a recent span. The walks of the four instances share one slot per
  clock.
* The normalizers store about 5.1 Mbit at C = 4,096 for four instances
  (statistics 1.7, SK sums and their close copy 2.3, SK flags 1.0), against
  2.7 Mbit planned, because the plan left out the SK sums. The close copy is
  needed because every channel of a window closes within one sample, faster
  than the test can take them. No requirement sets this figure, so only the
  area estimate is exceeded.
* The SK window test takes about 9 C clocks after a window's last sample, so
  with SK enabled a block becomes ready up to 36 samples later than the ring
  alone allows at M = 4,096 and N_t = 1. This reduces the ring slack of at
  least 43 blocks by less than one block.
* The SK shift of a stream's first window comes from its first sample alone,
  because no channel is live yet, and is 0 when that sample is excised. Bright
  channels can then clip at 2^16 - 1 for the whole window, which is flagged
  for nearly every channel (seed 2 of ``normalize`` flags 4,093 of 4,096). The
  first window's samples are written as 0 anyway when k_n is 8 or more.
* The dump reader reads ahead into the next packet while one is being sent,
  so a ring stop completes up to two packets rather than one. The round robin
  between instances is decided when a packet is handed to the mover, one
  packet ahead of the one on the stream.
* The dump mover keeps at most two reads of 4 KB outstanding, as the read caps
  of the memory port allow, so at 100 clocks of memory latency it streams
  0.75 beats per clock (``ring_dump``). Dumps use the read bandwidth left by
  the search, so no requirement sets this figure.
* After a commit restart, the frames that reach the detector while the old
  block's last tile is written to the ring belong to neither stream (3 frames
  at M = 256 in ``top_iso_config``). The old stream's blocks are complete, but
  the new stream starts a few frames after the old block boundary.

Timing
------

``make synth`` meets the 2,222 ps clock at the slow corner only by the layout
estimate of synthesis, with 12 ps to spare. Timed by ideal clock and fan-out
wires before any buffering, the worst negative slack is -530.5 ps. Most of
those paths end behind nets of high fan-out that layout buffers, and the rest
are carry chains that synthesis built as ripple adders because the estimate
met the clock. The worst of them by unit are the requantizer's output FIFO
pointers, the ring writer's burst address, the sifter's cluster match and the
normalizer's statistics rounding. These figures move by some tens of
picoseconds, and the count of failing endpoints by several times, from one
run to the next after small changes of the text. Only a routed design can
settle them.

* The sifter's cluster array (14,272 bits) is inferred as a memory. Synthesis
  builds it from registers, but the layout flow refuses a memory over 4,096
  bits, so it has to become a register array or move behind a RAM wrapper.
* The reset port is a false path before placement only. The layout steps must
  set ``COR_RESET_TIMED`` in the environment, and no layout step exists yet.
* The control port's ready outputs depend combinationally on the master's
  response ready (``awready`` and ``wready`` on ``bready``, ``arready`` on
  ``rready``), which keeps accesses back to back but leaves a path from input
  to output port.
* The memory manager gates its write valid with ``rst_n``, a path from the
  reset port to an output port that is timed only after placement.

Search targets
--------------

* The recovery of dispersed pulses at S/N 10 within one DM trial is not met
  for every pulse of ``top_search_pulse``. Of its 26 pulses, a 128-frame pulse
  is found 7.2 trials from its trial position and a 2-frame pulse 2.4 trials,
  and a 1-frame pulse reaches S/N 4.4 only and is not found. The
  floating-point model of the same input gives the same trials and S/N, so the
  integer pipeline is not the cause. At S/N 10 the S/N changes too little from
  one trial to the next for noise not to move the best trial, most of all for
  wide pulses, whose DM resolution is coarser than the largest DM step of 8
  samples. The integer pipeline's S/N stays within 0.7% of the floating-point
  model on all 26 pulses.
* The boxcar statistics of a trial are seeded from the first block after a
  start, which holds the normalizer's 2^k_n blank samples and the excised
  start samples. That block's variance is low, so S/N reads high for the next
  blocks, by a factor that decays by 7/8 per block. With k_n = 8 the first
  block is blank, and pulses injected at S/N 10 in the eighth block read 13 to
  14 in the model, so ``test_search_pulse`` places its pulses in block 24. A
  warm-up count of blocks covers part of it, but the count is at most 15.
* The boxcar S/N assumes white noise, while the 4/3-oversampled frames are
  correlated, so noise reaches the threshold more often than Gaussian
  statistics predict. ``top_search_pulse`` sees six noise candidates at S/N
  6.2 to 6.5 with a threshold of 6 in the 26 blocks it searches for pulses,
  each reproduced by the integer model.

Mutants
-------

The mutation table ``dv/mutants/mutants.tsv`` holds 36 rows, 18 in control
logic. Every row is killed except two waived as equivalent. Rows 8, 11 and 24
left the table because their lines are gone, and rows 42 and 43 were drawn to
make up the shares of the normalizer and the boxcar stage.

* Mutant 13, because the requantizer's frame flag reset value is overwritten by
  the first beat after reset, which always starts a frame.
* Mutant 15, because the segment table sequencer answers every operation one
  clock after taking it and the writer's reservation reaches the table at
  least five clocks after its close, so the ring writer leaves its waiting
  state in the same clock with or without the fault. It survived both
  ``ring_mem`` and ``ring_trig`` after pins were built. The equivalence is
  argued from the design, not proved.
* Mutant 10 survived once the detector passed samples on right after their
  last frame, because no reset met an output in progress any more. The
  ``detect`` test now resets the detector while it passes a sample on, which
  kills it.
* Mutant 36 survived ``ring_trig`` until the test checked that a request lost
  at the sifter's full trigger queue is refused in the next clock. The fault
  only delays that refusal by one clock.

Verification
------------

* The first twelve rows of the mutation table were run once before the table
  was committed. Later rows were committed before their first run.
* The ring slack figure of the scheduler (the longest wait of 18.5 block
  periods) is measured in the scheduler model by ``sched_mix`` only. The
  mixes that wait longest have slow instances with N_t of 16 or more, whose
  first blocks are ready after more than 1.5 million clocks even at M = 256,
  so no top-level run of about 500,000 clocks reaches them. Within 450,000
  clocks at M = 256 the model finds no wait longer than 4.3 block periods, so
  no top-level test of the worst case is built.
* The simulator's random start state is a trial feature of its current
  release.
* The normalizer's spectral kurtosis and zero-DM stages have been read by
  synthesis (``make elab``) but not yet timed. Their stages were sized by hand
  against the clock, each holding at most one multiply of up to 16 x 16 bits
  or one add of up to 42 bits, of three to five inputs where they are narrow.
* The top-level dump tests cannot place a trigger on a chosen clock, because
  a trigger follows the search of its block. ``top_dump_edges`` meets the
  writer's next segment at three segment phases set by the ring enable, and
  it bounds each span's first pinned slot by the writer's slot at block
  readiness and at a read shortly after the walk. The clock-by-clock offsets
  are covered by ``ring_trig`` only.
* ``TRIG_INST_OFF`` and ``TRIG_FIFO_FULL`` are not provoked at the top level.
  The first needs a stop in the few clocks between a candidate and its check,
  and the second is not expected in operation.
* The dump tests compare the dumped bytes exactly with the recorded channel
  stream and within 2 LSB with the model, because the FFT is not bit-exact.
  Their channel sink therefore never stalls, so that the stream holds every
  frame the ring writes.
* The round-robin check of ``top_dump_span`` lets the first instance send a
  second packet before the other's first, because the packet read ahead is
  chosen when the one before it starts, and the recording has no clock
  stamps to tell when the other span was pinned.
* The later phases of ``top_dump_tokens``, ``top_dump_faults`` and
  ``top_dump_edges`` bring back the tables loaded before a reset by swapping
  banks, which relies on the table contents being kept across a reset.
* The fault isolation test ``top_iso_fault`` raises only error responses
  (cause 2). No accepted configuration makes the design issue a burst outside
  its window, and an overrun needs the window reads of a block held off for
  about 16,384 instance samples, which is over a million clocks. Two
  instances therefore fault a few thousand clocks apart in seed 5, but never
  in one clock with different causes.
* ``top_iso_mode`` runs 570,000 to 610,000 clocks, beyond the 400,000 of the
  other top-level tests. A block of an instance takes 262,144 clocks at
  M = 4,096, a job must be in progress when the change lands, and the 24,576
  coefficients of M = 4,096 are loaded before the stream starts.
  ``top_iso_config`` runs about 420,000 clocks because it plays its stream
  twice, once as the reference.
* The isolation tests accept channel values within 2 LSB of the model, one
  more than the channelizer tests, because their noise and pulses drive the
  requantizer into its clamp, where the FFT's rounding, which is not
  bit-exact, can move a value by 2.
* The candidate arrival times of ``top_iso_flood`` and ``top_iso_config`` are
  the clocks at which an instance interrupt rose. The first candidate of a
  group is timed exactly, and the others that the harness takes with it get
  the same clock.
* Timing of the whole design has been estimated by synthesis
  (``make synth``), not measured after layout.
* The splits of the register block and of the boxcar core were checked by the
  ``regs``, ``regs_header``, ``boxcar`` and top-level tests, not by an
  equivalence proof.
* No test exercises the port checks for write data ahead of its address,
  because the memory manager sends write data only after its address.
* ``top_dump_span`` fails because it expects instance A's span to be dumped
  first. Its checks that a shared segment stays pinned by the second instance
  while the writer passes every other segment therefore find both spans
  released, and this case is shown only by ``ring_trig``, where two instances
  pin one segment.
