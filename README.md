# Coriander-FRB

Coriander-FRB is a real-time transient search block for a radio telescope
backend. It channelizes two polarizations with a 4/3-oversampled polyphase
filter bank, streams the channel voltages for inversion, keeps them in a
voltage ring in external memory, and searches the channelized power for
dispersed pulses in up to four independent search instances that share one
64-lane dedispersion engine. Everything runs on one 450 MHz clock.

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
  4,096 samples, shared by four instances under a credit scheduler.
- Boxcar detection of widths 1 to 128 with history records in memory, a
  candidate sifter and a 256-entry queue per instance.
- AXI4 memory manager with window checks, AXI4-Lite registers with admission
  control and per-instance interrupts.

Not built yet: formal proofs, the coverage run and layout. See
`doc/known_issues.rst`.

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | ports, registers and behaviour at the ports |
| `doc/architecture.rst` | units, data flow and memory layout |
| `doc/design_review.rst` | review findings and the tests that cover them |
| `doc/test_plan.rst` | tests, targets and cover points |
| `doc/known_issues.rst` | what is missing, failing or open |
| `sw/include/cor_regs.h` | C register header |
| `tools/README.rst` | tool versions and which tool runs each step |

## Building and testing

The test command is:

```
make lint elab gen-check test mutants
```

`.ci/run` installs what the project needs and runs the same command.
`make test` runs every unit and top-level test in both simulators on fixed
seeds and ends with a line `N passed, N failed`. `make mutants` runs the
mutation table in `dv/mutants/mutants.tsv`.

## Measured results

Every figure below is printed by the check scripts of `make test` or by
`make synth`, and the test or target that measures it is named in the table.
The tests listed in `dv/known_failures.txt` fail, each for the reason given
there.

| Target | Requirement | Measured | Test |
|---|---|---|---|
| Channel output against the double-precision model | -60 dBc or better | worst frame -77.5, -74.5, -70.1, -71.4, -67.1, -68.5, -64.3 and -65.6 dBc at M = 256, 512, 768, 1,024, 1,536, 2,048, 3,072 and 4,096 | `top_chan_accuracy` |
| Reconstruction by a NumPy 4/3 synthesis bank from the 8-bit output | 40 dB in band | 42.1 to 42.2 dB at M = 768, 41.4 to 41.8 dB at M = 4,096 | `top_reconstruct` |
| Dispersed pulses at S/N 10 | within one DM trial, S/N loss at most 5% | 23 of 26 pulses of widths 1 to 128 frames within one trial of their trial position, worst 7.2 trials (a 128-frame pulse, the same in the floating-point model), S/N within 0.7% of the floating-point model either way | `top_search_pulse` |
| Full input rate at admitted load with ring writes | zero dropped samples | no frame, ring or sample drop, 1,808 of 1,808 frames | `top_search_rate` |
| Full input rate at M = 4,096, four instances at 99.4% of the load limit, ring writes and dumps on | zero dropped samples | no frame or ring drop, 1,808 of 1,808 frames, every block searched, 4 segments dumped, engine 90.3% busy, memory writes 0.32 and reads 0.12 beats a clock | `top_search_rate_4096` |
| One instance flooded at 100 times its candidate quota | others' candidate latency grows by at most one block, nothing lost | flood at 102 to 104 times the quota, worst latency of the other three 9,869, 15,770 and 19,041 clocks without and 9,879, 15,768 and 19,041 clocks with the flood, against a block period of 16,384 clocks or more, nothing lost | `top_iso_flood` |
| Fetch-heavy block (N_DM = 1, delay 4,095, C = 16) | within its admission charge of 1,228 engine clocks | 1,063 and 1,028 clocks | `dedisp` |
| Mode change 4,096 to 768 and back | exactly 12 invalid frames | 12, later frames match the model | `top_mode_change` |
| Output FIFO at M = 4,096 with single-clock stalls | no drop | no drop | `top_output_drops` |
| Candidate queue flooded with 300 candidates | drops counted, nothing reordered | 256 kept, 44 counted | `top_search_queue` |
| Mutants | every one killed, at most two waived | 34 of 36 killed, 2 waived as equivalent | `make mutants` |
| Full-design synthesis at the slow corner | one 450 MHz clock (2,222 ps) | 897,947 cells, 168,819 registers, 2,354 macros, 818,288 um2 of which 686,653 in macros; worst slack +12 ps by the layout estimate, -530.5 ps before buffering (see `doc/known_issues.rst`) | `make synth` |

`make lint` and `make elab` pass with no warning on the top level and on every
unit.

`make synth` synthesizes the whole design at full size with the ASAP7 macros
behind the RAM wrappers and times it at the slow corner with the port delays
of `syn/cor_top.sdc`. It writes a summary of area, flops, macros and worst
paths by unit to `build/synth/summary.txt`. It is not part of `.ci/run`. The
tools behind each step are listed in `tools/README.rst`.
