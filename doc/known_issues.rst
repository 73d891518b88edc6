Coriander-FRB known issues
==========================

Each entry gives an issue and its reason. The tests that fail in the current
tree are listed, with their reasons, in ``dv/known_failures.txt``, which the
test run reads.

Not built yet
-------------

* Spectral kurtosis and zero-DM subtraction. A bypassed stage stands in their
  place, so the SK and zero-DM enable bits have no effect.
* Formal proofs. No proof has been set up yet. The pin properties (no pin on
  the writer's current or reserved segment, no write to a pinned segment, pins
  within quota) run only as concurrent assertions in simulation.
* Coverage run. It needs the units above to reach its cover points.
* Layout, equivalence of the routed netlists and the gate-level test. They run
  for a release only.
* Timing of the whole design after synthesis. Only units have been
  synthesized so far.

Design shortfalls
-----------------

* A commit that changes only ``PIN_QUOTA`` restarts the instance's stream,
  although the pin quota takes effect at once without a restart.
  ``START_FRAME`` moves to the commit and the instance loses a block, so
  ``top_dump_span`` fails.
* A ring stop or an error response on a dump read does not release the spans
  once the packet being sent and the one read ahead have completed. The rest
  of the span is sent and its dump done interrupt rises, so
  ``top_dump_faults`` fails.
* The last sample of a stream is never emitted by the detector, because it
  passes sample t on only during the first frame of sample t + 1.
* The fetch-heavy case N_DM = 1 (a delay of 4,095 samples, C = 16) takes 1,381
  engine clocks per block, 12% over the 1,228 that admission charges, because
  a new job waits one memory latency for the previous job's reads.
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
* A pin walk reads every slot from the oldest one the ring can hold, so a
  walk over a full 1,024-segment ring takes about 1,024 clocks before it
  reaches a recent span. The walks of the four instances share one slot per
  clock.
* The dump reader reads ahead into the next packet while one is being sent,
  so a ring stop completes up to two packets rather than one.

Mutants
-------

Two mutants of ``dv/mutants/mutants.tsv`` are waived as equivalent. Mutant 8
left the table when the radix-3 stage's pass-through of input saturation
marks, which are always clear, was removed.

* Mutant 13, because the requantizer's frame flag reset value is overwritten by
  the first beat after reset, which always starts a frame.
* Mutant 15, because the segment table sequencer answers every operation one
  clock after taking it and the writer's reservation reaches the table at
  least five clocks after its close, so the ring writer leaves its waiting
  state in the same clock with or without the fault.

Verification
------------

* The first twelve rows of the mutation table were run once before the table
  was committed. Later rows were committed before their first run.
* No line or branch coverage has been measured.
* The simulator's random start state is a trial feature of its current
  release.
* Timing has been estimated by synthesis for single units only, not measured
  after layout.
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
