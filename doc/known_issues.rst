Coriander-FRB known issues
==========================

Each line gives an issue and its reason. Features not built yet come first.

Not built yet
-------------

* Detector and integrator. The channelizer path is built first, and the search
  path follows it.
* Normalizer and interference excision. Same reason.
* Dedispersion engine and its scheduler at the top level. They are tested as a
  unit (``dedisp``) and are connected after the normalizer that feeds them.
* Boxcar and threshold stage. Same reason.
* Candidate sifter and queues. Same reason.
* Triggers, pins, token buckets and the dump reader. They build on the ring
  writer, which is built first.
* Formal proofs. They need the scheduler, the pins and the queues they prove.
* Coverage run. It starts once every unit runs at the top level.
* Mutant runs. A unit's mutants join when its own tests first pass.
* Layout, equivalence of the routed netlists and the gate-level test. They run
  for a release only.

Specification open points
-------------------------

* The normalizer's output scale and its start-up after a restart are not fixed.
  They are set with the normalizer against the S/N target.
* The spectral kurtosis estimator and the format of ``SK_LOW`` and ``SK_HIGH``
  are not fixed. Same reason.
* The time constant of the boxcar statistics and the format of the statistics
  beat of a record are not fixed. Same reason.
* The ring slack under the deficit round-robin scheduler is not given yet. It
  depends on the scheduler's final timing.

Weaknesses found by analysis
----------------------------

* The engine keeps a delay in 12 bits, but Delta(d, c) reaches 4,096 when
  B(d) x U is at least 2^36 - 2^23, and the value then wraps to 0. The
  rounding of the delay formula allows that value, so the delay needs 13 bits.

Measured misses
---------------

No test run has been recorded here yet.
