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

* At the top level the restart that a mode change causes reaches the detector
  a few clocks after the last old-mode frame, before that frame's sample has
  left the detector, so the last sample of the old mode is cut. The detector
  test shows the sample passed on in full when the detector ends the stream at
  the epoch change by itself.
* Every accepted commit of a running instance restarts its stream at once,
  where a restart is specified only for a change of N_t, N_f, the N_sk code or
  the window, at the stream's next block boundary. A commit of thresholds,
  tolerances or the DM grid therefore also drops the blocks in progress.
* The engine loads its own copy of the DM grid a clock or two before it
  grants a block's first job, and the boxcar stage takes the grid in the clock
  after the grant. A DM-grid commit that becomes active within those clocks
  makes the boxcar stage clear the history one block before the engine
  changes the grid.
* After a restart the boxcar stage starts no DM of any instance until the DM
  in progress has been drained and every row it took before the restart has
  left its pipeline, about 20 clocks after that DM's last row.
* The fetch-heavy case N_DM = 1 (a delay of 4,095 samples, C = 16) takes 1,381
  engine clocks per block, 12% over the 1,228 that admission charges, because
  a new job waits one memory latency for the previous job's reads.
* The boxcar stage takes about 25 clocks per DM trial (16 data beats and
  9 record clocks), 64% of the planned 16 samples per clock, so very small
  jobs can hold the engine back.
* The FFT stores about 1.03 Mbit at M = 4,096 for both polarizations, against
  0.75 Mbit estimated when it was planned. No requirement sets this figure, so
  only the area estimate is exceeded.
* The pin walk as designed would run one segment table operation per 3 clocks
  instead of the planned one slot per clock, because each operation is a read,
  a modify and a write through one sequencer.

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
