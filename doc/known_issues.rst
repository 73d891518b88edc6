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
* The engine's SK flag lookup. The normalizers answer lookups, but the engine
  does not issue them yet, so flagged samples are not zeroed at the top level.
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
* The normalizer's spectral kurtosis and zero-DM stages have been read by
  synthesis (``make elab``) but not yet timed. Their stages were sized by hand
  against the clock, each holding at most one multiply of up to 16 x 16 bits
  or one add of up to 42 bits, of three to five inputs where they are narrow.
* Spectral kurtosis and zero-DM are checked bit for bit by the ``normalize``
  unit test only. No top-level test enables them yet.
