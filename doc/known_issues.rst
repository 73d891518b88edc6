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
* The dump reader, token buckets and spectral kurtosis flags do not drive
  the registers yet, so ``TRIG_STATUS``, ``TOKEN_LEVEL``, ``DUMP_COUNT`` and
  ``SK_FLAG_COUNT`` read 0 and the dump done interrupt never rises.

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
* The pin walk as designed would run one segment table operation per 3 clocks
  instead of the planned one slot per clock, because each operation is a read,
  a modify and a write through one sequencer.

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
* Timing of the whole design has been estimated by synthesis
  (``make synth``), not measured after layout.
* The splits of the register block and of the boxcar core were checked by the
  ``regs``, ``regs_header``, ``boxcar`` and top-level tests, not by an
  equivalence proof.
* No test exercises the port checks of the dump stream or those for write
  data ahead of its address, because the dump reader is not built and the
  memory manager sends write data only after its address.
