Coriander-FRB known issues
==========================

Each entry gives an issue and its reason. The checks that fail in the
current tree are listed by test, seed and check name in
``dv/known_failures.txt``, which the test run reads (see Known failures in the
test plan).

Tree dedispersion mode
----------------------

* The top-level tree tests run at reduced sizes (C up to 256, N_DM up to 320
  at the top level, see the test plan), because a block at the reference size
  (C = 1,024, N_DM = 2,048, about 19,500 entries) takes about 600,000 engine
  clocks and a test would need several million clocks of simulation.
* The late payment of a tree job that a restart ends is charged at the job's
  end, one clock after the restart, so the new stream's credit pays it.

Full-Stokes detection
---------------------

* Full-Stokes detection is not yet part of the block. The cross products
  and the Q, U and V terms of one channel (``cor_detect_stokes_term``) and
  the output unit ``cor_stokes`` are built and pass their unit tests
  (``cross``, ``stokes`` and ``stokes_round``), but the detector's Q, U and
  V sums, the port on ``cor_top``, the ``STOKES`` and counter registers, the
  stream count and the rate rule are not, so no Stokes value reaches the
  ports and no top-level test runs full Stokes.
* ``cor_stokes`` expects a context to present no channels in the 16 clocks
  after a cut (``CUT_QUIET_CLOCKS``). Its assertions check this. A closing
  beat can wait up to 20 clocks in the merge, while the next sample's first
  beat can be formed 18 clocks after the cut. The bounded proof
  (``formal_stokes``, depth 16) finds no beat of the next sample behind a
  waiting closing beat, but no proof covers longer traces. A stopped or
  faulted instance starts again only after a commit and a new frame start,
  which the detector integration must keep longer than that.
* The merge buffer bound of four beats is proved only to a depth of 16 clocks
  from reset, with each instance's N_f held fixed, so an N_f change at a
  restart is not covered. An unbounded proof by ``abc pdr`` did not finish in
  15 minutes. The proof's cover task reaches a full buffer in 12 clocks, and
  three beats overflow at 11.
* Neither new unit has been laid out. Synthesized alone by the unit
  synthesis of ``make pnr``, ``cor_stokes`` meets the clock by 59 ps on the
  layout estimate (72,016 cells).
* V follows the IEEE/IAU sign only when the receiver's mixing inverts the
  spectrum. With an upright spectrum a right-handed field gives negative V,
  and software must negate it.

Layout
------

``make pnr`` lays out each unit of ``cor_top`` on its own (see the README for
the figures). All twelve units pass, each on the commit that its row names,
every one routed with no violation and proved equal to its RTL.

* The engine registers ``i_inst_cfg`` and ``i_inst_load`` at its boundary,
  and its clock tree is built with a skew limit of 100 ps (``CTS_ARGS`` in
  ``syn/config.mk``). Without the limit its clock arrivals spread over about
  540 ps, and because the port delays count their minimum from the earliest
  sink, a port path to a late register needed hundreds of picoseconds of hold
  buffers. Release 1.0's engine missed hold at both corners without these two
  changes. With the tree executor the engine synthesizes to 191,406 cells,
  against 87,527 before it, and the hold repairs after the clock tree bring it
  to 334,532 cells routed.
* ``cor_normalize`` missed hold at BC by -5.1 ps on 5 endpoints (the SK close
  registers behind ``u_sk.low_r``) in its first layout with the tree mode,
  repaired to a hold margin of 10 ps. Its second layout, repaired to the
  engine's margin of 40 ps, passes. An earlier run on release 1.0 missed
  setup on a net of 257 adder inputs that the resizer left unbuffered after
  placement, which a fanout limit of 32 in the SDC fixed. Units laid out on
  commits before 5410e3a were laid out without that limit.
* ``cor_ingest``, ``cor_pfb`` and ``cor_requant`` were not laid out again
  for release 1.1. Their RTL did not change outside assertion sections, and
  their unit synthesis on 1d2b6d2 writes netlists identical to those of
  5410e3a.
* ``cor_fft`` is laid out at 35% utilization and a placement density of 0.50,
  where every other unit but the memory manager takes 40% and 0.60. Under the
  shipped SDC (port delays from the unit's first register, fanout limit of 32)
  its layout at 40% and 0.60 left 345 router violations after ten passes,
  most of them shorts on M6 in one congested region.
* The layout reads copies of the platform's ``fakeregfile_*`` (1R1W)
  abstracts whose M4 obstruction covers the whole body, as the
  ``fakeram7_*`` abstracts' does (``syn/widen_obstructions.py`` writes them
  into the build folder). The platform's abstracts leave a 0.076 um strip of
  open M4 between their signal pins and their M4 power rails, where the
  router left thousands of spacing, end-of-line and short violations. An
  obstruction only takes routing room away, and the Liberty models are the
  platform's.
* The ring (64 segments) and the sifter (4 clusters, 16-entry queues) are
  laid out at reduced sizes, every other unit at full size. Each README row
  names the commit it ran on, and the RTL of that unit at that commit is the
  released one.
* The channel count cannot be reduced. Every mode up to 4,096 channels is
  accepted by the registers and the units reset into M = 4,096, so the FFT,
  filter, normalizer, engine and boxcar stage exist only at full size, and
  ``cor_fft`` (291,014 cells), ``cor_boxcar``, ``cor_normalize`` and
  ``cor_dedisp`` stay past 40,000 cells.
* The input and output delays of a unit in layout are counted from the clock
  arrival at its first register, which assumes that the neighbouring unit's
  registers see a clock within this unit's tree. Skew between units at the
  top level is not modelled, the glue in ``cor_top`` between units is timed
  by no layout run, and ``cor_top`` as a whole has not been laid out. The
  four normalizers are laid out as one (``INST = 0``).
* The clock tree of every unit but the engine is built without a skew limit,
  and leaves 138 to 821 ps of spread between the macro clock pins and the
  flops, which makes most of the hold buffers. Those units pass without the
  limit and have not been laid out again with it.
* The router is limited to 10 passes, so a run that does not converge ends
  with its violation count.
* The equivalence step proves the routed netlist equal to the RTL with
  registers free, one way: every power-up of the routed netlist acts as some
  power-up of the RTL. The detector's check gets two hours and five threads,
  because with one hour it left 21 bits of its registered squares open.
* ``make gate-smoke`` starts every flop of the netlist from a random value in
  four-state simulation and the macro models from random contents (the define
  ``COR_MACRO_RANDOM_START`` of their simulation models), because the
  simulator's random start over the whole netlist did not finish compiling in
  25 minutes. Started from unknown macro contents, the 12 invalid frames after
  reset carry unknown data, and ``PFB_SAT_COUNT`` and ``REQ_SAT_COUNT`` read
  unknown, because saturation flags computed from those contents are counted.

Design shortfalls
-----------------

* The window fetcher runs only one job ahead with its two window halves, so
  the first window of a job loads while the job before it computes its last
  channel block, which can take as little as 64 clocks. Admission charges each
  job for that (E in the interface's Admission section) as at M = 256, so that
  the load does not depend on M. At a larger M the charge is conservative, by
  up to 16% for a grid of 1,024 trials with D_max = 1,000 at N_f = 16 and
  M = 4,096, and by more for small grids whose compute and fetch clocks are
  close. ``dedisp_charge`` stays within 0.97 of the charges on every seed.
* Runs of one-trial jobs with short windows are held back by the memory
  latency, because the two window halves hide at most one block's load. At
  100 clocks of latency a block of 32 channels takes 211 clocks and one of 16
  channels 138 (``dedisp_charge`` seeds 27 and 28), within the 217 and 140.5
  charged only because those include E. A memory latency much above 100
  clocks would exceed them.
* The credits are held between plus and minus 2^20 engine clocks, the compute
  of the largest job. A job of 64 trials at C = 4,096 with a large D_max is
  charged up to 38,288 clocks more, and a debt beyond the bound is dropped.
* A delay data write after a mode change that swaps the delay table waits
  without a response until every instance that was running has restarted in
  the engine, because until then those streams still read the old table. The
  wait is at most C/4 + 8 clocks after the epoch changes (1,032 at C =
  4,096). The top-level runs saw waits of 2 clocks, and the long case is
  tested by ``dedisp`` seeds 22 and 23 only, at M = 256 with the mode
  unchanged. No status bit shows the wait.
* F0 after a mode change can be a later frame than the first new-mode frame,
  when the old stream's last sample is still being passed on as that frame
  arrives (possible from 4,096 to 768 channels at N_f = 1).
* While the fetcher or the tree read client holds 14 reads, the record
  prefetch takes the other 2 as reads complete. The prefetch keeps 8 records
  in flight and 3 reads outstanding, and ``ring_mem_pace`` measures one
  record per 39.0 clocks read and one per 50.7 clocks written back at 100
  clocks of latency beside flooding tree reads.
* The dump reader goes behind the engine's reads (see the memory port rules
  in the interface specification), so a dump slows down while the search
  fetches and gets less than the read bandwidth that the search leaves. In
  ``top_search_mix`` seed 2 (a fetch-heavy mix at 99.76% of the load limit,
  100 clocks of memory latency, a pinned span of 33 segments of 64 KB,
  ``tready`` high) the dump streams 28.6 to 28.7 bytes a clock (0.447 to
  0.448 beats) inside its packets in 528 reads of 4 KB, beside a window
  fetch of 0.379 beats a clock, and the read data channel runs at 0.84 beats
  a clock. Seed 1, whose packets meet no window fetch, streams 47.1 bytes a
  clock (0.736 beats). In the 13 of seed 2's 33 packets that meet a fetch of
  0.2 beats a clock or more (0.591 on average there) the dump streams 17.8
  bytes a clock (0.278 beats).
  Seed 4 keeps a dump in flight for about 200,000 clocks beside the
  fetch-heavy search and streams 0.475 beats a clock inside its packets
  beside a window fetch of 0.342, and 24.8 bytes a clock (0.387 beats) in
  the 13 of its 22 packets that meet such a fetch (0.455 on average there).
  While the engine holds 4 or more reads for long, a dump gets one 4 KB read
  in about every 1,024 clocks, 4 bytes a clock. Seed 5 measures that case
  at 250 clocks of memory latency, where a fetch of one read in 65 clocks
  already holds 4 reads. In the 8 of its 46 packets that meet a fetch of 0.2
  beats a clock or more (0.484 on average there) the dump streams 7.8 bytes
  a clock (0.121 beats), and over all its packets 18.2 bytes a clock beside a
  fetch of 0.199. Of its 654 gaps between dump reads inside packets, 36 are
  1,000 clocks or longer, the longest 1,280 clocks, which is the 1,024-clock
  bound plus about one read's latency. Seed 4 has 39 such gaps of 1,369, the
  longest 1,130 clocks. The test prints these figures but checks only the
  cap of 2 dump reads, since the specification gives no dump rate. Seed 5
  runs in ``make release-test`` only. A dump in a longer stretch of engine
  reads (a tree instance's flooding reads, or a fetch that never pauses) has
  not been measured.
* The S/N is not bit-exact, so when two peaks of one cluster lie within a
  fraction of a percent of each other, the design may report either one as
  the candidate's best peak. In ``top_search_mix`` seed 8 the design reports
  t = 1,948 at trial 0 (S/N 12.66), while the model's integer S/N puts
  t = 1,946 at trial 2 first (12.641 against 12.633) and its floating-point
  S/N puts trial 0 first. The candidate checks therefore accept another peak
  of the model's cluster within the S/N tolerance, tried after every plain
  match. A difference of this form was seen earlier on a seven-trial mix
  (t = 1,860 at trial 0 against t = 1,857 at trial 2), whose stimulus was not
  kept, and that exact case was not reproduced. In seeds 1 to 6 and 8 of that
  mix the design's dedispersed sums equal the dedispersion of its own ring,
  and its boxcar records match the specification's formulas bit for bit.
* At 100 clocks of memory latency, with the ring at 16 B per clock and the
  filterbank writers at their full 0.25 beats per clock, a tree row's 8-beat
  write takes 30.2 clocks (``ring_mem_pace``), because the port's 8 writes, 2
  of them kept for the ring, turn over slowly at that latency. K_row is 32
  clocks for that reason. With the filterbank writers idle a row write takes
  21.3 clocks, and rows whose 9-beat source is read as two bursts take 23.9
  clocks of reads with the dump reader asking all the time.
* The boxcar stage takes a trial in 16 clocks while its record prefetch keeps
  up. At a job switch that the prefetch did not predict (a block of more than
  64 trials split by another instance's job, or a restart) the drain waits
  about one memory latency. An instance with fewer than about 15 trials per
  block needs each record back before its write-back and next read, and then
  takes more than 16 clocks per trial, while the engine makes a trial at most
  every 4C clocks, 64 or more. A record read ahead for a trial that the drain
  does not reach next is dropped and read again.
* A peak takes three sifter clocks, and with the closing of the cluster it
  opens at most four, which matches the boxcar stage's pace with no margin.
  An assertion guards the event buffer. The harness watches its level
  (``cor_tb_level_watch``), and its worst level was 1 of 32 entries in
  ``top_iso_flood`` (seeds 1 and 2, with one instance at 100 times its quota)
  and in ``top_search_mix`` (seeds 1 and 2). No run has measured a higher
  level.
* A read that waits in the control port's slot returns the register values of
  the clock in which it is answered, not of its handshake.
* The ring writer adds the ring base and the segment offset in two halves in
  two clocks. A ring base changed during a reservation while the ring is
  stopped would trip the assertion ``a_split_sum``, although that reservation
  is discarded at the next enable.
* At a restart the old stream's full tiles in the normalizer's corner turn
  wait for the old stream's reads before they are written, and they are
  dropped if the new stream fills its first tile first. The tightest case is
  a mode change from C = 4,096 (N_f = 1) to M = 256 with N_t = 1, which
  leaves about 1,024 clocks for 1,024 beats. A tile cut in mid-write can carry
  new-stream samples in its last burst. Such a tile belongs to a block in
  which the old stream ends, which the engine never searches, and the new
  stream writes its own tiles over it. Only an overtake before the write
  starts is tested (``normalize``).
* An instance commit is checked at both the M in force and the M of an
  accepted mode change that has not yet taken effect. With a 768, 1,536 or
  3,072-channel mode committed before the first sample, an instance commit
  with N_f 3, 6 or 12 is therefore refused with ``COMMIT_NF`` until
  ``CHAN_ACTIVE`` shows that mode.
* A mode commit is refused with ``COMMIT_BUSY`` until the previous one's
  epoch change, so a second mode commit after reset waits until samples
  arrive. The rules on held configurations and pending mode changes are
  tested on the register block's bench (``regs_window_hold``) only.
* The FFT stores about 1.03 Mbit at M = 4,096 for both polarizations, against
  0.75 Mbit estimated when it was planned. No requirement sets this figure, so
  only the area estimate is exceeded.
* A pin walk reads every slot from the oldest one the ring can hold, so a
  walk over a full 1,024-segment ring takes about 1,024 clocks before it
  reaches a recent span. The walks of the four instances share one slot per
  clock.
* The normalizers store about 5.1 Mbit at C = 4,096 for four instances
  (statistics 1.7, SK sums and their close copy 2.3, SK flags 1.0), against
  2.7 Mbit planned, because the plan left out the SK sums. No requirement sets
  this figure.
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
* ``RING_STATUS[0]`` can read 0 between a write of 1 to ``RING_CTRL`` and
  the end of the enable's check (a few clocks, or up to about 360 behind
  queued instance commits), if the stop of the previous ring completes
  during that check. Once the enable is accepted the
  bit reads 1 until the ring stops again. ``top_ring_reenable`` holds the
  write responses for 300 clocks or more, so it does not reach this case.
* The specification bounds the start of slot 0 after a stop only from below
  (the clear takes 1,024 clocks). ``top_ring_reenable`` allows a frame
  period, a burst and 128 clocks beyond that.
* The dump mover keeps at most two reads of 4 KB outstanding, so at 100
  clocks of memory latency it streams 0.75 beats per clock (``ring_dump``).
  Dumps use the read bandwidth left by the search, and no requirement sets
  this figure.
* After a commit restart, the frames that reach the detector while the old
  block's last tile is written to the ring belong to neither stream (3 frames
  at M = 256 in ``top_iso_config``).
* A valid or ready output can stay high in the clock in which ``rst_n`` first
  falls, until the first clock edge samples it.
* An overrun faults the instance one clock after the normalizer refuses the
  write, so the engine has one more clock in which it can issue reads for that
  instance, and a window or response fault of the instance in the clock of
  the refused write is recorded as the cause instead.
* A stop, or a fault raised outside the engine, kills the engine's jobs for
  that instance one clock after the instance state changes, because the
  scheduler registers the state. A beat that the boxcar stage takes in that
  clock is not marked stale. The restart still marks the beat taken in its own
  clock, through a path of four cells from the engine's restart input to its
  drain output.
* After a restart the engine starts no block of the new stream until the
  instance's ring count has read zero, which the normalizer reports from the
  restart until its corner turn takes it. This ordering is argued from the
  RTL and checked by ``dedisp`` seed 24 with a chosen lag of 60 clocks and by
  ``top_mode_inflight``, and it is not proved.
* After a mode change the first 12 samples of a stream are excised, so with
  k_n = 4 the variance at t = 16 rests on three updates. The first normalized
  samples of such a stream are then ill-conditioned: one LSB of power, within
  the FFT's and detector's stated tolerance, can move a sample by up to 127
  codes, and in the model about 5% of channels saturate at t = 16.

Timing
------

``make synth`` meets the 2,222 ps clock at the slow corner only by the layout
estimate of synthesis, with 9 ps to spare. Timed by ideal clock and fan-out
wires before any buffering, the worst negative slack is -1,019.7 ps. Most
failing paths end behind nets of high fan-out that layout buffers, chiefly
the address pins of the normalizers' SK close RAMs (a net of 48 loads ahead of
36 macro pins), the engine's accumulator bank read row, and the ring's segment
list address behind its sequencer. The rest are
carry chains that synthesis builds as ripple adders because the estimate meets
the clock, and 16 x 16 multiplies. These figures move by some tens of
picoseconds, and the count of failing endpoints by several times, from one
run to the next after small changes of the text. Only a routed design can
settle them. Every unit with such paths has been routed, and every one meets
setup and hold at both corners (see Layout).

* The reset port is a false path before placement only. The layout steps set
  ``COR_RESET_TIMED``, so every routed unit times it under the port delays.

Search targets
--------------

* The recovery of dispersed pulses at S/N 10 within one DM trial is met for
  25 of the 26 pulses of ``top_search_pulse``. A 1-frame pulse at trial
  position 19.36 (seed 1, check ``one_trial:pulse3`` in
  ``dv/known_failures.txt``) is found at DM 18, 1.36 trials away, in the
  floating-point model exactly as in the design, because at S/N 10 the noise
  lets trial 18 at width 2 read 7.8 against 7.4 at trial 19. With the grid
  step at the pulse width, as the interface prescribes, a pulse at S/N 10 is
  found within one trial in most cases but not in every one. The integer
  pipeline's S/N stays within 0.59% of the floating-point model on all 26
  pulses.
* In tree mode, ``top_tree_pulse`` seed 1 (1-frame pulses, C = 128 and
  N_DM = 192 at M = 1,024) finds 2 of its 4 pulses within one trial. The
  pulse at trial position 127.69 is found at DM 129, 1.31 trials away, and
  the one at 91.90 is not found at all, because the tree's best S/N there is
  5.70 against the threshold of 6 (the model's direct search reads 7.36 on
  the same samples). The integer model on the design's own ring makes the
  same misses, and the design's S/N stays within 0.34% of the
  floating-point tree, so these are target misses of the tree mode, whose
  per-channel timing error is larger than direct mode's. The check fails on
  them as ``one_trial:pulse3`` and ``found:pulse2``, the two entries of seed
  1 in ``dv/known_failures.txt``. Seeds 2 to 8 find every
  pulse within one trial, with seeds 2, 3 and 5 to 8 run by ``make
  release-test``.

  The plan's channel delays lie up to 2 samples from round(sweep u(c)),
  with an RMS error of 0.60 samples (``tree_plan.delay_error``), because
  the builder rounds each level's split on its own. The builder's path
  rule (``method="path"``) lowers that to 0.49 samples with 14 more
  entries. With it the design finds the pulse that was below the threshold
  at S/N 6.48 (direct 7.36) at its trial, but it reads the pulses at trials
  151.92 and 127.69 at DM 154 and 129, and the direct search on the same
  samples reads the first at DM 150, 1.92 trials away. With the path rule
  seed 2 reads its pulse at trial 114.80 at DM 116, as the direct search
  does, where the level rule's plan reads DM 114. These runs of the path
  rule were made on Verilator with the test's generator and check given the
  path rule's plan, and the integer model on the same ring agrees. At one
  frame and S/N 10 the S/N stays within about 1 of its peak over 3 to 5
  trials, so which trial peaks follows the noise in both modes, and a more
  accurate plan moves the misses rather than removing them. The level rule
  therefore stays the builder's default.
* At C = 1,024 and N_DM = 2,048 the one-trial target depends on where a
  pulse lies against the sample grid. In a trial run of ``top_tree_refsize``
  seed 1 whose pulses of two samples started two frames off the grid, so that
  each covered three samples in part, the pulses at trial positions 40.3 and
  200.6 were found at DM 39 and 198 (1.30 and 2.60 trials away) by the design
  and by the integer and floating-point models alike. The test now places
  its pulses on whole samples. With the noise of seed 1, pulses of one sample
  at the same positions are found at DM 39 (1.30 trials) by the
  floating-point model, which was not run in the design. Seed 2 runs pulses
  of one sample with its own noise and finds both within one trial.
* The boxcar S/N assumes white noise, while the 4/3-oversampled frames are
  correlated, so noise reaches the threshold more often than Gaussian
  statistics predict.

Formal proofs
-------------

* ``formal_frames.hist`` assumes the ingest's spacing of hop rows, which
  ``formal_frames`` proves on the ingest, but the two proofs are not composed
  in one model. It takes "drained" from the filter's own signal and does not
  prove that the FFT and its reorder buffer are then empty. It checks
  addresses, frame starts, the invalid flag and the mode, not word contents,
  gap flags or frame numbers, and it has no cover task, because its first
  frame needs four rows of 64 beats, too deep for a bounded search in the
  time of ``make formal``.
* ``formal_pins`` proves ``cor_ring_seq`` and ``cor_ring_walk`` separately
  under contracts of the writer, walk, trigger unit and dump scheduler. The
  contracts are checked only by assertions in simulation
  (``a_one_reservation``, ``a_move_reserved``, ``a_span_end_walked``,
  ``a_start_idle``, ``a_pin_not_writer``). The quota-cut rule of admission
  lives in the register block and is not proved.
* ``formal_window`` holds the windows constant. A window change while a
  request is in the check pipeline is checked only in simulation
  (``a_issue_in_window``).
* ``formal_queue`` runs at 64 entries, which uses the 64 x 64 register-file
  models rather than the shipped 256-entry tiling.
* ``formal_wait`` has no cover task. A bounded search for a third instance
  granted while the first waits did not finish in 300 s, and one for a late
  payment (about 26 clocks from reset) reached only 21 clocks in 900 s, so
  only planted faults show that its checks can fire.
* ``formal_wait`` assumes the tree executor's contract (a tree job ends at
  the latest at its time limit, and no job is decided meanwhile), and
  ``formal_wait.limit`` proves the limit on the executor's job control, but
  the two are not composed in one model. That a job is taken within
  4 K_block clocks of its grant is checked only in simulation
  (``a_tree_taken_at_once``).
* ``formal_tree`` takes the adder, the plan checks and the memory port from
  their contracts, and the adder's contract is not asserted in
  ``cor_dedisp_tree_add``. That a table entry leaves only at its answer, its
  refusal or a drop after a kill is proved, and no separate simulation
  assertion checks it.
* ``formal_tree`` runs in ``make formal`` with a table of 4 entries. The run
  at the shipped 16 entries (``formal_tree.shipped``, about two minutes)
  passes when named and is left out of CI.
* ``formal_window`` keeps its own copy of the memory manager's client caps,
  so a cap changed in ``cor_mem`` must be copied to the wrapper.
* The scheduler's ``since_r``, which only assertions read, sits outside the
  assertion section of ``cor_dedisp_sched``, so synthesis removes it as
  unused logic.

Mutants
-------

The mutation table ``dv/mutants/mutants.tsv`` holds 66 rows. Rows 8, 11,
21, 22, 24 and 25 left the table because their lines are gone, and rows 23,
31, 54 and 70 because their faults do not build. Rows 45 to 50 and 53 to 67
were drawn over the RTL of the tree mode, and rows 68 to 78 over the
full-Stokes units, the scheduler and the tree executor's issue stage. Rows 53, 65 and 67 survive their tests
and are proved equivalent to the original by ``dv/mutants/prove.py``, which
``make mutants`` runs for them. Two rows are waived, each by an argument and
not a proof.

* Mutant 13, because the requantizer's frame flag reset value is overwritten by
  the first beat after reset, which always starts a frame.
* Mutant 51, because a stopped or restarted instance's credit that starts at
  -1 half clock instead of 0 is held at 0 before the instance's first block is
  ready, except after a late payment of a tree job that the restart ended,
  when the difference of one half clock matters only if the credit is exactly
  0 at the first grant decision. In that case the fault can change a grant,
  so this waiver is not an equivalence.
* The proof of row 67 takes as given that no whole block is in an
  instance's ring before its first restart since reset, and that the fetcher
  and the tree executor report work only for jobs granted since reset. The
  proof of row 65 runs at a candidate queue depth of 4 (at the shipped 256 it
  passed once in about 14 minutes, outside CI). No automated check shows that
  the proofs' assumptions still allow real traces, and one cover run of row
  67's wrapper reached a granted tree job after a restart.
* Mutant 15 was waived as equivalent until a ring stop was found that is taken
  one clock before the next slot's reservation, which happens when the ring is
  disabled a few clocks after a frame that crossed a segment end. With the
  fault the reservation's done is ignored, the writer waits forever and the
  next enable writes nothing. ``ring_mem`` now stops the ring 0 to 12 clocks
  after such a move and checks that each new enable writes from the ring
  base, and the assertion ``a_inflight_wait`` fails first. The row is active
  and killed.
* The late payment of ``cor_dedisp_sched`` and the write table count of
  ``cor_dedisp_tree_issue`` changed without a row on their lines. Rows 76 and
  77 were drawn over the whole of those two files, because
  ``dv/mutants/draw.py`` has no filter for changed lines, and both fell
  elsewhere. The table count statement spans two lines and cannot be drawn
  at all, and it feeds only assertions.
* Row 73 (the Stokes merge's close selects reset to all ones) is killed only
  by assertions of ``cor_stokes_merge``. With the assertions left out it
  passes every seed of ``stokes``, because the selects are set only in the
  first clock after reset, when no instance is granted and no beat moves, so
  no port differs. Run without assertions, the check scripts of ``cross`` and
  ``stokes`` catch rows 68, 71, 72, 74 and 75 on their own.

Verification
------------

* CI keeps its budget only by running many top-level tests on one simulator
  and their later seeds in the release target (see Run time in the test
  plan). On the released tests ``.ci/run`` passed in 1,814 s on 8 cores
  with 8 jobs, 14 s over the 30-minute aim, with 9,017 s of processor time
  in ``make test``. ``.ci/run`` was not run on 2 cores on the released
  tests. From the processor time of the 8-core run it could come close to or
  exceed the 60-minute aim, below CI's limit of 120 minutes.
* ``make release-test`` was not run on the released tests. Its runs of
  ``top_search_reset`` seed 4, ``top_ring_reenable`` seed 4 and
  ``top_lite_pipelined`` seed 2 and the product simulator's runs of
  ``top_search_reset`` and ``top_ring_reenable`` passed on their own. Of the
  two pulse tests, ``top_search_pulse`` seeds 1 to 5 and ``top_tree_pulse``
  seeds 1 and 2 were run on Verilator and passed but for the listed checks.
* ``make release-test`` was last run in full on 7b68acf with 6 jobs on 6
  cores, beside the 2-core CI measurement on the other two: 149 runs passed
  and the two listed runs failed as ``dv/known_failures.txt`` gives
  (``top_search_pulse`` and ``top_tree_pulse`` seed 1 on the product
  simulator), in 1,773 s and 10,480 s of processor time. It includes both
  runs of ``top_tree_refsize`` on both simulators and the Verilator run of
  ``top_tree_pulse`` seed 8.
* CI checks the search target of ``top_search_pulse`` on seeds 1 and 11
  and that of ``top_tree_pulse`` on seed 1. Only the one-trial misses of
  seed 1 are known failures, so a failure of any other check of those runs,
  or of seed 11, fails CI. Their other pulse widths (``top_search_pulse``
  seeds 2 to 5 and 12, ``top_tree_pulse`` seeds 2 to 8), the mode change while the engine
  computes or drains (``top_mode_inflight`` seeds 2 and 3), the record read
  and window fetch faults of ``top_iso_fault`` (seeds 2 and 4), both runs
  of ``top_tree_refsize`` and the other moved runs listed in
  ``doc/test_plan.rst`` run only in ``make release-test``. A fault that only
  those runs would catch is found at a release, not in CI.
* ``make coverage`` reaches every cover point of the test plan except
  ``cover_credit_top`` and ``cover_credit_bottom``, which are listed with their
  reasons in ``dv/coverage_unreached.txt``. Whether an admitted mix can bring a
  credit to its upper bound has not been worked out.
* The ``regs`` test moves the epoch after a mode change's done only in its
  gain and delay step. Its other steps move the epoch and ``CHAN_ACTIVE`` in
  the clock of the done, earlier than the design does.

* The first twelve rows of the mutation table were run once before the table
  was committed. Later rows were committed before their first run.
* The ring slack figure of the scheduler (the longest wait of 18.5 block
  periods) is measured in the scheduler model by ``sched_mix`` only. The
  mixes that wait longest have slow instances with N_t of 16 or more, whose
  first blocks are ready after more than 1.5 million clocks even at M = 256,
  so no top-level run of about 500,000 clocks reaches them.
* The simulator's random start state is a trial feature of its current
  release.
* The DM-grid race at a block's first grant is tested in ``dedisp`` (seeds 20
  and 21) only. Seed 21, a change one clock after the grant, also passes on
  the design before the fix, because the unit bench has no boxcar stage, and
  no top-level test commits a grid at that clock.
* The engine registers its configuration inputs and grants no job in the
  clock in which a changed configuration reaches its scheduler, so that a
  commit in the clock before a block's first grant still prepares the block
  again. No test places a commit in that clock. The assertion
  ``a_no_grant_on_move`` checks the paused grant at every configuration
  change of the tests.
* ``TRIG_INST_OFF``, ``TRIG_FIFO_FULL``, window faults, two owners faulting
  in one clock with different causes, and an overrun are reached in unit
  tests only (``ring_trig``, ``mem_fault``, ``normalize_overrun``). At the top
  level the first needs a stop in the few clocks between a candidate and its
  check, the second is not expected in operation, no accepted configuration
  issues a burst outside its window, and an overrun needs a block's reads held
  off for over a million clocks. ``top_iso_fault`` raises error responses
  only.
* The top-level dump tests cannot place a trigger on a chosen clock, because
  a trigger follows the search of its block. ``top_dump_edges`` meets the
  writer's next segment at three segment phases set by the ring enable. The
  clock-by-clock offsets are covered by ``ring_trig`` only.
* The dump tests compare the dumped bytes exactly with the recorded channel
  stream and within 2 LSB with the model, because the FFT is not bit-exact.
  Their channel sink therefore never stalls, so that the stream holds every
  frame the ring writes.
* The later phases of ``top_dump_tokens``, ``top_dump_faults`` and
  ``top_dump_edges`` bring back the tables loaded before a reset by swapping
  banks, which relies on the table contents being kept across a reset.
* ``top_iso_mode`` runs 570,000 to 610,000 clocks and ``top_search_pulse``
  seeds 11 and 12 about 1.1 million, beyond the 400,000 of most top-level
  tests, because their instances integrate over many frames or a block takes
  long at M = 4,096.
* The isolation tests accept channel values within 2 LSB of the model, one
  more than the channelizer tests, because their noise and pulses drive the
  requantizer into its clamp, where the FFT's rounding can move a value by 2.
* The candidate arrival times of ``top_iso_flood`` and ``top_iso_config`` are
  the clocks at which an instance interrupt rose. The first candidate of a
  group is timed exactly, and the others that the harness takes with it get
  the same clock.
* The splits of the register block, the boxcar stage, the engine's fetcher,
  the ring writer and the dump reader were checked by their unit and
  top-level tests, not by an equivalence proof.
* ``tree_exec`` lets leaf loads of a killed instance be taken up to 8 clocks
  after the kill, because the interface limits only its read and write
  bursts.
* ``tree_exec`` models the window fetch as a separate unit that loads a
  channel block 612 clocks after its request in the charge seeds, and does
  not share the read data bus with the executor's reads. It drives the
  window fetch's loaded flag high from the end of a load until the half's
  release, because the executor waits on a level. The interface gives
  neither the loaded and release protocol nor an ID or outstanding cap for
  the executor's memory clients.
* No test exercises the port checks for write data ahead of its address,
  because the memory manager sends write data only after its address.
* The unit testbenches of the requantizer, ring and dump reader check that
  their outputs are quiet after every clock edge that samples reset low, as
  the interface states, and no longer in the clock in which reset first
  falls.
