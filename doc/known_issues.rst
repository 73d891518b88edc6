Coriander-FRB known issues
==========================

Each line gives an issue and its reason. Features not built yet come first.

Not built yet
-------------

* Spectral kurtosis and zero-DM subtraction in the normalizer. A bypassed
  stage stands in their place, so the SK enable and zero-DM enable bits have
  no effect and no SK window is ever flagged.
* Zeroing of SK-flagged samples in the engine, and the SK-window condition of
  block readiness. Both need the SK flags, so a block is ready as soon as its
  samples are in the ring.
* Boxcar and threshold stage. It follows the engine that feeds it.
* Candidate sifter and queues. They follow the boxcar stage.
* Triggers, pins, token buckets and the dump reader. They build on the ring
  writer, which is built first.
* Formal proofs. They need the scheduler, the pins and the queues they prove.
* Coverage run. It starts once every unit runs at the top level.
* Mutant runs. A unit's mutants join when its own tests first pass.
* Layout, equivalence of the routed netlists and the gate-level test. They run
  for a release only.

Specification open points
-------------------------

* The spectral kurtosis estimator and the format of ``SK_LOW`` and ``SK_HIGH``
  are not fixed. They are set with the SK stage against the S/N target.
* The time constant of the boxcar statistics and the format of the statistics
  beat of a record are not fixed. They are set with the boxcar stage.
* The ring slack under the deficit round-robin scheduler is not given yet. The
  random admitted-mix test (``sched_mix``) is to check it.

Design shortfalls
-----------------

* The detector passes an instance sample on only during the first frame of
  the next sample, so the last sample of a stream is never written at a stop,
  a restart or a mode change, and a sample waits while no frames arrive.
* A job whose drain to the boxcar stage had started before a restart runs to
  its end, and the peaks from its rows are not suppressed yet. The second
  review's case 6 is therefore fixed only in part.
* A delay of exactly 4,096 samples is not handled. Delta(d, c) reaches 4,096
  when B(d) x U is at least 2^36 - 2^23, and the specification allows delays
  up to 4,096 samples, but the engine's delay path is 12 bits wide and has to
  be widened.

Weaknesses found by analysis
----------------------------

* Between the mode change done interrupt and the switch of ``CHAN_ACTIVE``,
  the bank that a gain or delay data write reaches is not specified, and
  either bank may still be in use by frames or jobs. The interface therefore
  asks software to write those tables only after ``CHAN_ACTIVE`` has switched.

Measured misses
---------------

* The fetch-heavy case of the ``dedisp`` test (N_DM = 1, a delay of 4,095
  samples, C = 16) takes 1,381 engine clocks per block, 12% more than the
  1,228 that admission charges, because a new job waits one memory latency
  for the previous job's reads. An admitted fetch-bound instance can
  therefore use more engine time than its load.
* The FFT stores about 1.03 Mbit at M = 4,096 for both polarizations (delays
  0.29, radix-3 buffer 0.15 and the double-buffered reorder buffer
  0.59 Mbit), against about 0.75 Mbit estimated when the block was planned.
  No requirement sets this figure, so only the area estimate is exceeded.
