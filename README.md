# Coriander-FRB

Coriander-FRB is a real-time transient search block for a radio telescope
backend. It channelizes two polarizations with a
4/3-oversampled polyphase filter bank, streams the channel voltages for
inversion, keeps them in a voltage ring in external memory, and searches the
channelized power for dispersed pulses in up to four independent search
instances that share one 64-lane dedispersion engine. Everything runs on one
450 MHz clock.

```
ADC X,Y -> ingest -> pfb -> fft -+-> requant -+-> channel stream (AXI4-Stream 128b)
                                 |            +-> ring writer ---------------+
                                 +-> detect -> normalize -> filterbank rings |
                                                   |                         v
AXI4-Lite <-> regs      engine <- rings <----- memory manager (AXI4 512b) <--+
                          +-> boxcar -> sifter -> candidate queues (regs)     |
                                         +-> triggers, pins -> dump reader ---+
                                                                 +-> dump stream (AXI4-Stream 512b)
```

## Features

- Channel counts 256, 512, 768, 1,024, 1,536, 2,048, 3,072 and 4,096, chosen
  at run time, with hop 3M/4 and the commutator's circular shift, so channel
  phase stays continuous for inversion.
- 12-tap polyphase filter with 18-bit symmetric coefficients in half storage,
  active and shadow banks, and a mode change at a hop boundary that marks
  exactly 12 frames invalid.
- 4-lane mixed-radix FFT with a bypassable radix-3 stage, 18-bit samples,
  per-stage scaling and saturation flags, truncated twiddle multipliers and
  borrow-save constant multipliers.
- Per-channel gain and 8-bit requantization, frame-atomic output FIFO of
  2,048 beats.
- Voltage ring writer with segment and slot tables and a reserved next
  segment, trigger spans from the candidate's DM delay, a token bucket and a
  pin quota per instance, pin walks through a one-operation-per-clock segment
  table sequencer, and round-robin dumps on a 512-bit AXI4-Stream port.
- Detector with truncated squarers and four integration contexts, normalizer
  with running statistics, spectral kurtosis flags, zero-DM subtraction and
  filterbank ring writes.
- Dedispersion engine with 64 lanes, up to 2,048 DM trials and delays up to
  4,096 samples, shared by four instances under a credit scheduler, with 14
  window reads in flight. Each stream keeps the delay table bank it started
  with, so a mode change that swaps the table never mixes two tables in one
  block.
- Tree (FDMT) dedispersion, chosen per instance: a plan built by the model's
  reference builder and placed in the instance's window, executed for every
  block by a tree executor with entry read-ahead, a table of unanswered row
  writes compared in parallel, 64-lane sums with halving and saturation, and
  leaves read through the window buffer. Tree jobs of at most 256 entries or
  64 roots share the scheduler, the accumulator banks and the drain with
  direct jobs, pay their nominal charge at the grant and any overrun at their
  end, and stop at four times their charge with a plan fault. Candidate times
  and trigger spans take each trial's sweep, and each trial has its own
  warm-up.
- Boxcar detection of widths 1 to 128 at 16 clocks per DM trial, with history
  records prefetched from memory, a candidate sifter and a 256-entry queue per
  instance.
- AXI4 memory manager with window checks, AXI4-Lite registers with registered
  ready outputs, admission control and per-instance interrupts.

This is release 1.1, which adds the tree dedispersion mode to every feature of
release 1.0. `doc/known_issues.rst` lists each target that the block misses
with its best figure and reason, and each check that is skipped or waived.

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | ports, registers and behaviour at the ports |
| `doc/architecture.rst` | units, data flow and memory layout |
| `doc/design_review.rst` | review findings and the tests that cover them |
| `doc/test_plan.rst` | tests, targets, cover points and run times |
| `doc/formal.rst` | formal proofs, their assumptions and depths |
| `doc/known_issues.rst` | what is missing, failing or open |
| `sw/include/cor_regs.h` | C register header |
| `tools/README.rst` | tool versions and which tool runs each step |

## Building and testing

The test command is:

```
make lint elab gen-check test coverage formal mutants
```

`.ci/run` installs what the project needs, runs these targets in turn and
ends with one line `N passed, N failed`. `make test` runs every unit and
top-level test on fixed seeds, with line and branch coverage counted in the
Verilator runs, and `make coverage` merges and checks that coverage. Every
unit test runs every seed in both simulators. A top-level test runs in CI on
one simulator, or on both for a few short ones, and its runs on the other
simulator (`release=` in its `test.cfg`) and its later seeds that repeat a
case CI already runs (`release_seeds=`) are kept for `make release-test`, as
are both runs of `top_tree_refsize` (`release_only=`), which are too long for
CI. The runs of each test are listed in
`doc/test_plan.rst` under Run time. `make formal` runs the SymbiYosys proofs,
and `make mutants` runs the mutation table in `dv/mutants/mutants.tsv` and
proves the rows marked proved equal to the original.

A release also runs `make release-test`, `make synth` (the whole design at
full size, timed at the slow corner) and `make pnr` (each unit placed, routed,
timed at both corners and proved equal to its RTL), with `make gate-reset` and
`make gate-smoke` on the synthesized top. They run outside CI. The tools behind each step are
listed in `tools/README.rst`.

## Measured results

Every figure below was printed by the make target or test named in its row.
The checks listed in `dv/known_failures.txt` fail, each for the reason given
there. The list names each by test, seed and check, and any other failure of
those tests fails the test run.

| Target | Requirement | Measured | Measured by |
|---|---|---|---|
| Channel output against the double-precision model | -60 dBc or better | worst frame -77.5, -74.5, -70.1, -71.4, -67.1, -68.5, -64.3 and -65.6 dBc at M = 256, 512, 768, 1,024, 1,536, 2,048, 3,072 and 4,096 | `top_chan_accuracy` |
| Reconstruction by a NumPy 4/3 synthesis bank from the 8-bit output | 40 dB in band | 42.1 to 42.2 dB at M = 768, 41.4 to 41.8 dB at M = 4,096 | `top_reconstruct` |
| Dispersed pulses at a matched-filter S/N of 10, each width searched on its own grid | within one DM trial, S/N loss at most 5% | 25 of 26 pulses of widths 1 to 128 frames within one trial (worst of those 0.81 trials); one 1-frame pulse at 1.36 trials, the same in the floating-point model; S/N within 0.59% of the floating-point model on all 26 | `top_search_pulse` (seed 12 in `make release-test`) |
| Pulses at S/N 10 in the first searched block after the warm-up | integer S/N within 5% of the floating-point model | within 0.3%, and every pulse's S/N between 4 and 13 in the floating-point model, 3 seeds | `top_search_warmup` (seeds 2 and 3 in `make release-test`) |
| Full input rate at admitted load with ring writes | zero dropped samples | no frame, ring or sample drop, 1,808 of 1,808 frames | `top_search_rate` |
| Full input rate at M = 4,096, four instances at 99.9% of the load limit, ring writes and dumps on | zero dropped samples | no frame or ring drop, 1,808 of 1,808 frames, every block searched | `top_search_rate_4096` |
| One instance flooded at 100 times its candidate quota | others' candidate latency grows by at most one block, nothing lost | latency of the other three grows by at most 10 clocks against a block period of 16,384 clocks or more, nothing lost | `top_iso_flood` |
| Tree mode: dispersed pulses at S/N 10, widths 1 to 128 frames on the grid rule, reference plans of C = 64 to 256 and N_DM = 32 to 192 | within one DM trial, integer S/N loss at most 5% against the floating-point tree | 26 of 28 pulses within one trial (worst of those 0.88 trials); two 1-frame pulses miss (one at 1.31 trials, one below the threshold), the same in the integer model; integer S/N within 0.3% of the floating-point tree; tree over direct S/N 0.88 to 1.12, and 0.77, 0.93, 0.94 and 0.95 for the four 1-frame pulses of seed 1; the plan's channel delays within 2 samples of the direct delays, RMS 0.60 | `top_tree_pulse` (seeds 2 to 8 in `make release-test`), `test_tree` |
| Tree mode at the reference size, C = 1,024 and N_DM = 2,048 (R = 19,462), four blocks | within one DM trial, integer S/N loss at most 5% | two pulses at 0.30 and 0.60 trials, S/N within 0.6% of the floating-point tree, every trial's record written once per block and equal to the model's | `top_tree_refsize` (`make release-test` only) |
| Tree and direct instances at full input rate, ring writes and dumps on | zero dropped samples | no frame or ring drop, no fault, every block searched, at 99.73% of the load limit at M = 256 and 99.82% at M = 4,096 | `top_tree_rate` (seed 2 in `make release-test`) |
| Tree jobs against their nominal charge at 100 clocks of memory latency, four filterbank writers and dumps running | each block within the sum of its jobs' charges | 0.50 to 0.79 of the charge per block | `top_tree_charge` |
| Tree executor alone, reference plans of C = 64, 256 and 1,024 | within the nominal charge | 20.7 to 23.8 clocks per entry at C = 64 and 256, each block at 0.50 to 0.63 of its charge; at C = 1,024 and N_DM = 2,048 three blocks at 0.57 to 0.63, all 52,287 row writes and 24,576 root rows equal to the model | `tree_exec` seeds 7, 8 and 11 |
| Dump bandwidth beside a fetch-heavy search at the load limit | none stated | 0.447 beats a clock inside packets beside a window fetch of 0.379, 0.736 with no fetch beside them; a dump through the whole search 0.475 beside a fetch of 0.342, and the search misses its block bound on a copy of the design without the dump reader's lower priority; at 250 clocks of memory latency 0.121 beats beside a fetch of 0.484 | `top_search_mix` seeds 1, 2, 4 and 5 |
| Sifter event buffer | no overflow | worst level 1 of 32 entries | `top_iso_flood`, `top_search_mix` |
| Boxcar drain rate | 16 clocks per DM trial | 16.00 clocks per trial at 100 clocks of memory latency | `boxcar` seed 9 |
| Fetch-bound block (N_DM = 1, C = 128) | within its admission charge | 8,604.5 engine clocks against 10,340 charged | `dedisp` seed 19 |
| Engine time per job run against admission charge | within charge | within charge on all 25 seeds, worst 0.968 (seed 28) | `dedisp_charge` |
| Mode change 4,096 to 768 and back | exactly 12 invalid frames | 12, later frames match the model | `top_mode_change` |
| Delay table across a mode change's bank swap | old-stream rows with the old table, new-stream rows with the new one | 0 wrong of 144 old-stream and 896 new-stream beats | `dedisp` seeds 22, 23 |
| Mode change while the engine searches an old-stream block | old blocks searched with the old table or stale as specified, new stream matches the model | 3 of 3 placements (job fetching, computing, draining) | `top_mode_inflight` (seeds 2 and 3 in `make release-test`) |
| Last old-mode sample at a mode change | written to the search ring | tiles 8 to 19 of the old stream and every new-stream tile match the model, the last one holding the last old-mode sample | `top_mode_search` |
| Output FIFO at M = 4,096 with single-clock stalls | no drop | no drop | `top_output_drops` |
| Formal proofs | the five acceptance properties, and the tree mode's write table, wait bound and time limit | 12 proofs and 10 cover tasks pass, 11 proofs unbounded (the tree executor's write table at 4 entries, 16 shipped) and the Stokes merge buffer bound to a depth of 16 | `make formal` |
| Line and branch coverage | 90% each, every cover point | 98.8% of lines (4,218 of 4,270), 97.6% of branches (2,972 of 3,045) on the Verilator runs of CI, the full-Stokes units included; every cover point, the tree mode's included, but two credit bounds and the halved tree sum that clamps, listed with reasons (`formal_halve` proves the last unreachable) | `make coverage` |
| Mutants | every one killed or proved equivalent, at most two waived | 61 of 66 killed, 3 proved equivalent by induction (rows 53, 65, 67), 2 waived by argument (deliberate test bugs, applied to copies), the whole table in each CI run above | `make mutants` |
| CI on 8 cores | 30 minutes | 1,814 s (30.2 minutes) on a clean clone with an empty HOME, 8 jobs on a machine idle but for a unit synthesis of a few minutes at the start, 9,017 s of processor time in `make test`, 408 passed, 0 failed (see `doc/known_issues.rst`) | `.ci/run` |
| CI on 2 cores | 60 minutes (CI stops at 120) | 2,604 s (43.4 minutes) with `taskset -c 0,1` and 2 jobs, 4,883 s of processor time, on 7b68acf, not repeated on the released tests | `.ci/run` |
| Full-design synthesis at the slow corner | one 450 MHz clock (2,222 ps) | 1,202,002 cells, 245,429 registers, 2,912 macros, 1,020,139 um2 with the tree mode; worst slack +9 ps by the layout estimate, -1,019.7 ps before buffering, and the worst path of each unit in its summary (see `doc/known_issues.rst`) | `make synth` |
| Layout of every unit at WC and BC, routed netlist equal to its RTL | no violation, no negative slack | 12 of 12 units pass, each on the commit that its row names, routed with no violation and proved equal to their RTL (see Layout) | `make pnr` |
| Synthesized top in the simulator, started from random flop and macro contents | `top_smoke` passes | passes in 43 s (seed 1) on the netlist of the synthesis row: 17 frames, the 5 valid ones against the model, and the counters | `make gate-smoke` |
| Synthesized top started from unknown values | every control output known after reset | passes on the netlist of the synthesis row, 65 clocks checked, no unknown control output | `make gate-reset` |

## Layout

`make pnr` synthesizes each unit of `cor_top` on its own, places and routes
it with the stock OpenROAD flow on ASAP7 at the WC and BC corners from one
config (`syn/config.mk`) and one SDC (`syn/cor_top.sdc`), and proves the
routed netlist equal to its RTL. `make pnr UNIT=cor_fft` lays out one unit.
The ring (`COR_MAX_SEGMENTS=64`) and the sifter (`COR_MAX_CLUSTERS=4`,
`COR_QUEUE_DEPTH=16`) are laid out at reduced sizes and every other unit at
full size, because the channel count cannot be reduced. A unit passes when
every net is routed, the router reports no violation, setup and hold slack
are not negative at either corner, every port has a minimum and a maximum
delay, the reset port is timed and the equivalence check passes.

Each row was measured by `make pnr UNIT=<unit>` on the commit it names, whose
RTL of that unit is the released one apart from assertion sections, which
synthesis does not read. The FFT row ran on 8df1849 with the FFT's
utilization of 35% and placement density of 0.50 given on the command line,
the settings that ea65dab puts into `syn/config.mk`. Slacks are in picoseconds, from the
flow's sign-off reports. The layout reads the platform's 1R1W register-file
abstracts through copies whose M4 obstruction covers the whole body
(`syn/widen_obstructions.py`), because the platform's abstracts leave open M4
beside their pins where the router left violations. An obstruction only takes
routing room away. The engine's clock tree is built with a skew limit of
100 ps, and every other unit's without a limit (see `doc/known_issues.rst`).

| Unit | Sizes | Cells synthesized / routed | Macros | WC setup | WC hold | BC setup | BC hold | Router violations | Equivalence | Result | Commit |
|---|---|---|---|---|---|---|---|---|---|---|---|
| `cor_ingest` | full | 2,036 / 3,164 | 0 | +483.8 | +15.7 | +1,301.9 | +9.9 | 0 | equivalent | pass | 5410e3a |
| `cor_pfb` | full | 101,041 / 141,834 | 396 | +203.5 | +15.4 | +1,013.4 | +6.8 | 0 | equivalent | pass | 5410e3a |
| `cor_fft` | full | 292,840 / 361,961 | 202 | +269.4 | +37.1 | +927.0 | +7.1 | 0 | equivalent | pass | 8df1849, floorplan of ea65dab |
| `cor_requant` | full | 17,300 / 42,346 | 112 | +195.5 | +50.0 | +909.1 | +5.5 | 0 | equivalent | pass | 86bb5dd |
| `cor_ring` | 64 segments | 45,351 / 71,524 | 24 | +70.0 | +24.3 | +698.3 | +8.1 | 0 | equivalent | pass | db52521 |
| `cor_mem` | full | 13,761 / 23,761 | 0 | +200.5 | +43.4 | +606.6 | +8.7 | 0 | equivalent | pass | 1d2b6d2 |
| `cor_regs` | full | 42,323 / 52,024 | 0 | +120.1 | +29.5 | +880.5 | +7.7 | 0 | equivalent | pass | 1d2b6d2 |
| `cor_detect` | full | 30,280 / 44,834 | 64 | +201.6 | +45.1 | +738.6 | +3.3 | 0 | equivalent | pass | 1d2b6d2 |
| `cor_normalize` | full | 65,858 / 153,842 | 420 | +50.1 | +34.1 | +649.9 | +17.2 | 0 | equivalent | pass | 2b937e7 |
| `cor_dedisp` | full | 191,263 / 334,532 | 350 | +257.3 | +72.8 | +747.1 | +20.5 | 0 | equivalent | pass | c3c6945 |
| `cor_boxcar` | full | 118,555 / 163,684 | 20 | +60.9 | +30.3 | +577.2 | +5.0 | 0 | equivalent | pass | 6026d10 |
| `cor_sifter` | 4 clusters, 16-entry queues | 66,457 / 86,383 | 0 | +263.3 | +35.2 | +1,110.7 | +8.9 | 0 | equivalent | pass | 1d2b6d2 |

The tools behind each step, and the versions used, are listed in
`tools/README.rst`. `cor_top` itself, whose glue between the units is
170 cells, is not laid out as a whole.
