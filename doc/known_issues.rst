Coriander-FRB known issues
==========================

Each entry gives an issue and its reason. The tests that fail in the current
tree are listed, with their reasons, in ``dv/known_failures.txt``, which the
test run reads.

Not built yet
-------------

* Triggers, pins, token buckets and the dump reader. They build on the ring
  writer and the sifter, which came first, so every trigger request is counted
  as refused, the first review's quota-cut sequence (finding 6) cannot be
  shown at the top level, and ``top_search_pins`` fails.
* Spectral kurtosis and zero-DM subtraction. A bypassed stage stands in their
  place, so the SK and zero-DM enable bits have no effect.
* Formal proofs. They need the pins and the trigger path that several of them
  prove.
* Coverage run. It needs the units above to reach its cover points.
* Layout, equivalence of the routed netlists and the gate-level test. They run
  for a release only.
* Timing of the whole design after synthesis. Only units have been
  synthesized so far.

Design shortfalls
-----------------

* The last sample of a stream is never emitted by the detector, because it
  passes sample t on only during the first frame of sample t + 1.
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
* The boxcar stage takes about 25 clocks per DM trial (16 data beats and
  9 record clocks), 64% of the planned 16 samples per clock, so very small
  jobs can hold the engine back.
* The boxcar and sifter settings are taken at the first drained row of a
  block, so a commit that lands between the engine's start of a block and its
  first drained row applies one block early.
* The sifter drops the clusters whose block-end closing is in progress when
  the instance restarts, because the restart clears the cluster slots at once.
* The FFT stores about 1.03 Mbit at M = 4,096 for both polarizations, against
  0.75 Mbit estimated when it was planned. No requirement sets this figure, so
  only the area estimate is exceeded.
* The pin walk as designed would run one segment table operation per 3 clocks
  instead of the planned one slot per clock, because each operation is a read,
  a modify and a write through one sequencer.

* Every accepted commit of a running instance restarts its stream, even a
  commit that changes no field marked restart or no field at all.
  ``START_FRAME`` moves to the first frame after the commit, the window fetch
  starts again at ring tile 0, and the blocks that the engine has not started
  are lost. A change of the DM grid, the thresholds or the sifter settings
  therefore does not take effect from the next block the engine starts, and
  ``top_iso_config`` fails.

Mutants
-------

Two mutants of ``dv/mutants/mutants.tsv`` are waived as equivalent. Mutant 8
left the table when the radix-3 stage's pass-through of input saturation
marks, which are always clear, was removed.

* Mutant 13, because the requantizer's frame flag reset value is overwritten by
  the first beat after reset, which always starts a frame.
* Mutant 15, because pins are not built yet, so a segment reservation never
  fails and the ring writer leaves its waiting state in the same clock with or
  without the fault. It has to be run again once pins are built.

Verification
------------

* The first twelve rows of the mutation table were run once before the table
  was committed. Later rows were committed before their first run.
* No line or branch coverage has been measured.
* The simulator's random start state is a trial feature of its current
  release.
* Timing has been estimated by synthesis for single units only, not measured
  after layout.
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
