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
* The engine's zeroing of SK-flagged samples. The normalizer flags windows
  and counts them, but the engine still reads flagged samples, so a pulse in a
  flagged window is found and ``top_search_sk`` fails.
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
* The voltage ring drops frames at M = 4,096 when several instances write
  their filterbanks. In ``top_search_rate_4096`` (four instances at 89.5% of
  the engine, memory latency 100 clocks without jitter) ``RING_DROP_COUNT``
  reaches 112 of 1,808 frames, at a steady rate over the run, although the
  memory port section promises that ring writes keep pace at that latency. The
  same input with the ring and instance 0 alone (C = 4,096, the largest
  filterbank) drops none, and with instances 1 to 3 alone (C = 1,024, 512 and
  256) it drops 19, so the loss grows with the number of filterbank writers,
  not with their bytes. The ring's writes (ID 0) never had more than 4
  outstanding, against their cap of 8, while the other writers reached their
  shared cap of 6.
* The pin walk as designed would run one segment table operation per 3 clocks
  instead of the planned one slot per clock, because each operation is a read,
  a modify and a write through one sequencer.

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
* A stream whose first sample is excised, which is every stream that starts at
  a mode change, gives its first SK window a shift of 0. Channels whose power
  is above 65,535 are then clipped throughout that window and flagged low when
  ``SK_LOW`` is above 0. This follows the specification and is shown by the
  model test ``test_kurtosis``.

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
* The ring slack figure of the scheduler (the longest wait of 18.5 block
  periods) is measured in the scheduler model by ``sched_mix`` only. The
  mixes that wait longest have slow instances with N_t of 16 or more, whose
  first blocks are ready after more than 1.5 million clocks even at M = 256,
  so no top-level run of about 500,000 clocks reaches them. Within 450,000
  clocks at M = 256 the model finds no wait longer than 4.3 block periods, so
  no top-level test of the worst case is built.
* The simulator's random start state is a trial feature of its current
  release.
* Timing has been estimated by synthesis for single units only, not measured
  after layout.
