Coriander-FRB test plan
=======================

Every test is self-checking and runs in both simulators on fixed seeds with
assertions on. Expected values come from the transaction-level NumPy model in
``dv/model`` or from an independent implementation inside the test, never from
the design. A test lives in ``dv/tests/<name>/`` and ``make test`` runs them
all. A test that cannot run, or whose check cannot parse its input, fails.

The status column says whether the test exists in the repository. Whether it
passes is recorded by the test run and, while it fails, in the known issues.

Unit tests
----------

.. list-table::
   :header-rows: 1
   :widths: 14 52 20 14

   * - Test
     - Checks
     - Covers
     - Status
   * - ``fifo``
     - Random push and pop against a queue, full and empty, flop and RAM
       depths, reset in mid-traffic, random initial state.
     - shared FIFO
     - exists
   * - ``ram``
     - Both RAM wrappers at a flop size and a macro size against a model array.
     - RAM wrappers
     - exists
   * - ``model``
     - The model's own checks, first the borrow-save quantization of
       1.0017332478 to 1, 2^0 + 2^-9 and 2^0 + 2^-9 - 2^-12, and of 3.25.
     - reference model
     - exists
   * - ``fft``
     - Every size against numpy.fft scaled by 2^-S, error below the FFT's
       budget, order and frame tags, a full-scale tone clamped with the
       right sign, reset in mid-frame, random initial state.
     - FFT, CW overflow corner case
     - exists
   * - ``pfb``
     - Ingest and filter bit-exact against the filter formula, circular
       shift, frame numbers, gaps mid-hop and on a hop boundary,
       one-polarization beats, mode changes 4,096 to 768 and back with no
       bank read and written in one clock.
     - review findings 1 and 7
     - exists
   * - ``requant``
     - Gain formula bit-exact, bank swap, tuser, single-clock stalls at
       M = 4,096 with no drop, long stalls with whole-frame drops.
     - review finding 2
     - exists
   * - ``ring_mem``
     - Ring bytes and segment table against the model, early close at a mode
       change, nothing dropped at 100 clocks of latency, window refusal, 4 KB
       rule, error response, reset in mid-traffic.
     - ring writer, memory manager
     - exists
   * - ``regs``
     - Reset values, read and write, W1C, counters, held load-port write,
       every refusal reason with loads from the test's own formula, the
       fetch-bound refusal, window overlap at instance commit, ring enable and
       mode commit, accesses in the first clock after reset, back-to-back
       accesses, random initial state.
     - review finding 6 (pins tied to 0), second-review cases 2 and 3
     - exists
   * - ``regs_header``
     - The C register header agrees with the register package in every offset
       and field.
     - register header
     - exists
   * - ``detect``
     - Power and integration for four contexts against the model, excision of
       invalid and gap frames.
     - detector and integrator
     - exists
   * - ``normalize``
     - Running statistics, ring tile layout in memory, and SK flags and
       zero-DM once they are built.
     - normalizer
     - exists
   * - ``dedisp``
     - Delays and dedispersed sums bit-exact from the ring contents, jobs of
       nearly equal size, random fetch stalls of odd and even length with no
       accumulator half read and written in one clock, the bounded-wait
       assertion on instance mixes (seed 10), lane-op throughput and the
       fetch-heavy case N_DM = 1 at a delay of 4,095 and C = 16 against its
       admission charge.
     - engine, second-review cases 1 and 4
     - exists
   * - ``sched_mix``
     - The three overrun mixes of the first review and random admitted mixes
       run for many block periods with no overrun, a saved-credit mix that must
       not starve a fast instance.
     - review finding 3, second-review case 1
     - not built yet
   * - ``boxcar``
     - Boxcar sums and S/N against the model within 5%, history across
       blocks, record crossing 4 KB, prefetch waiting for the write response,
       warm-up.
     - boxcar stage
     - not built yet
   * - ``sifter``
     - Clustering against the model, 16 open clusters, block quota, full
       queue, pop of an empty queue, pop and push in one clock.
     - sifter, candidate queue
     - not built yet
   * - ``ring_pins``
     - A trigger whose oldest slot is the writer's next segment, at every clock
       offset around the segment end, two instances on one segment, a span
       waiting for the writer, a span cut at its quota, token bucket refusals.
     - review finding 5
     - not built yet
   * - ``ring_dump``
     - Packet format, header fields, a segment closed early, tkeep, tid,
       round-robin between instances, stalls on ``tready``.
     - second-review case 5
     - not built yet

Top-level tests
---------------

.. list-table::
   :header-rows: 1
   :widths: 18 48 20 14

   * - Test
     - Checks
     - Covers
     - Status
   * - ``top_smoke``
     - Register ID, M = 256 with a model prototype, a tone, frame numbers and
       tuser.
     - end to end
     - exists
   * - ``top_chan_accuracy``
     - Every size against the double-precision model, printing dBc, and the
       8-bit output within 1 LSB of the model's requantization.
     - -60 dBc target
     - exists
   * - ``top_reconstruct``
     - NumPy 4/3 synthesis bank on the 8-bit output at M = 768 and 4,096,
       printing the in-band SNR.
     - 40 dB target
     - exists
   * - ``top_cw_overflow``
     - Full-scale CW tone without scaling, saturation flags in tuser and
       ``FFT_SAT_FLAGS``, values clamped.
     - CW overflow corner case
     - exists
   * - ``top_gaps``
     - Gaps mid-hop and on a hop boundary, one-polarization beats, flagged
       frames, counters and logs.
     - gap corner case, review finding 7
     - exists
   * - ``top_mode_change``
     - 4,096 to 768 and 768 to 4,096 mid-stream with continuous input, old
       frames exact, exactly 12 invalid frames, first new hop at 3 or later.
     - mode change corner case, review finding 1
     - exists
   * - ``top_output_drops``
     - M = 4,096 with ``tready`` high and with single-clock stalls and no drop,
       long stalls with whole-frame drops counted.
     - review finding 2
     - exists
   * - ``top_ring``
     - Ring contents against the model at 100 clocks of latency,
       ``RING_DROP_COUNT`` 0.
     - ring writer
     - exists
   * - ``top_reset``
     - Reset in mid-traffic, an access in the first clock after reset not
       accepted, normal operation after, a random initial state.
     - reset rules
     - exists
   * - ``top_search``
     - Dispersed pulses at S/N 10 recovered within one DM trial with S/N at
       most 5% below the floating-point model.
     - search target
     - not built yet
   * - ``top_flood``
     - One instance flooded at 100 times its candidate quota, the others'
       candidate latency grows by at most one block and they lose nothing.
     - isolation target
     - not built yet
   * - ``top_full_rate``
     - Full input rate at admitted load with ring writes running, zero dropped
       samples and no overrun.
     - throughput target
     - not built yet
   * - ``top_fetch_rate``
     - N_DM = 14 at an 8-sample step, N_DM = 1 and C = 16 at 100 clocks of
       latency, engine busy time against the block period, and the
       fetch-bound configurations that admission must refuse.
     - review finding 4, second-review case 2
     - not built yet
   * - ``top_trigger_wrap``
     - A trigger span that wraps the ring end, dump packets and header fields
       against the model.
     - ring wrap corner case, second-review case 5
     - not built yet
   * - ``top_pins``
     - Two instances pinning overlapping segments while a third is
       reconfigured, and the quota-cut sequence of the first review.
     - pin corner case, review finding 6
     - not built yet
   * - ``top_restart``
     - Commit restarts and a mode change with jobs in flight, no results from
       the discarded job, no ring write before its reads end.
     - second-review case 6
     - not built yet
   * - ``top_fault``
     - Window violation and error responses on one instance, the others and the
       channelizer unaffected, clear and restart.
     - fault isolation
     - not built yet

Formal proofs
-------------

Each property is proved at small sizes with SymbiYosys and also written as a
concurrent assertion that runs in simulation. A bounded proof states its depth,
and an undecided proof fails.

=================  ============================================================  ==============
Proof              Property                                                      Status
=================  ============================================================  ==============
``formal_frames``  every input sample enters exactly the frames its hop implies  not built yet
``formal_wait``    an instance with a ready job and a credit that is not         not built yet
                   negative is granted before any other is granted twice
``formal_window``  no burst leaves its owner's window                            not built yet
``formal_pins``    the writer never writes a pinned segment, and pins stay       not built yet
                   within quota
``formal_queue``   candidate queues lose, duplicate and reorder nothing          not built yet
=================  ============================================================  ==============

Other checks
------------

================  =============================================================  ==============
Target            Check                                                          Status
================  =============================================================  ==============
``make lint``     Verilator and slang on every shipped file list, no warning     exists
                  without a written waiver
``make elab``     synthesis reads the whole design and finds no unintended       exists
                  latch, loop, undriven or multiply driven net
``make test``     every test above in both simulators                            exists
coverage          90% of lines and branches, and every cover point below         not built yet
mutants           30 one-line faults drawn across the units, each caught by its  not built yet
                  test or proved equivalent, at most two waived
``make pnr``      routed netlists with no DRC violation or negative slack at     not built yet
                  both corners, equivalence to the RTL, gate-level smoke test
================  =============================================================  ==============

Targets
-------

===============================================================  ====================
Target                                                           Test
===============================================================  ====================
channel output within -60 dBc of the double-precision model      ``top_chan_accuracy``
reconstruction at 40 dB SNR or better in band, M = 768 and        ``top_reconstruct``
4,096
pulses at S/N 10 within one DM trial, S/N loss at most 5%        ``top_search``
flooded instance: others' latency grows at most one block,       ``top_flood``
nothing lost
full input rate at admitted load, ring writes on, zero drops     ``top_full_rate``
===============================================================  ====================

Cover points
------------

The coverage run must hit each of these.

* Every channel count, and mode changes in both directions between 768 and
  4,096.
* A gap mid-hop, a gap on a hop boundary, a one-polarization beat.
* Saturation in the filter, in every FFT stage and in the requantizer.
* A frame dropped whole at the output FIFO, and a frame that just fits.
* A segment closed early, the ring wrapping, a frame dropped from the ring.
* Every commit refusal reason of an instance and of a mode commit, and every
  ring enable refusal.
* Every state transition of an instance and every fault cause.
* A table data write held by a pending commit.
* A status event and its W1C write in one clock.
* A pop of an empty queue, a pop and a push in one clock, a full queue.
* A block quota drop.
* Every trigger refusal: ring stopped, span active, quota, tokens.
* A pin walk meeting the writer's reservation, two instances on one segment, a
  span clipped at its start, a span waiting for the writer, a span cut at its
  quota.
* A stall of the dump stream.
* A scheduler fallback grant to the highest credit, and credits at both
  bounds.
* Unequal job sizes, and a fetch-bound job.
* A delay of exactly 4,096 samples.
* Accumulator stalls of odd and even length.
* A record split at 4 KB, and a record prefetch waiting for a write response.
* An error response for every memory client.
* A reset in mid-traffic and an access in the first clock after it.
