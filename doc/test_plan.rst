Coriander-FRB test plan
=======================

Every test is self-checking and runs in both simulators on the fixed seeds
of its ``test.cfg``, with assertions on. Expected values come from the
transaction-level NumPy model in ``dv/model`` or from an independent
implementation inside the test, never from the design. A test lives in
``dv/tests/<name>/`` and ``make test`` runs them all. A test that cannot run,
or whose check cannot parse its input, fails. Tests that fail in the current
tree are listed with their reasons in ``dv/known_failures.txt``.

Every test folder below is built. The tests, proofs and checks that are
planned but not built yet are listed at the end.

Unit tests
----------

.. list-table::
   :header-rows: 1
   :widths: 14 56 18 12

   * - Test
     - Checks
     - Covers
     - Seeds
   * - ``fifo``
     - Random push and pop against a queue, full and empty, flop and RAM
       depths, reset in mid-traffic, random initial state.
     - shared FIFO
     - 1 to 3
   * - ``ram``
     - Both RAM wrappers at a flop size and a macro size against a model array.
     - RAM wrappers
     - 1 to 3
   * - ``model``
     - The model's own checks, among them the borrow-save quantization of
       1.0017332478 to 1, 2^0 + 2^-9 and 2^0 + 2^-9 - 2^-12, and of 3.25, the
       scheduler simulation of ``dv/model/tests/test_search_sched.py``, and
       the SK flags, zero-DM rounding and engine zeroing of
       ``dv/model/tests/test_kurtosis.py`` against plain-loop rules.
     - reference model, review finding 3
     - 1
   * - ``sched_mix``
     - The scheduler model over 4,000 random admitted mixes of one to four
       instances at every channel count (fixed seeds), no overrun, the bounded
       wait, and the longest wait from ready to finished, which it prints.
     - ring slack, review finding 3
     - 1 to 4
   * - ``fft``
     - Every size against numpy.fft scaled by 2^-S, error below the FFT's
       budget, order and frame tags, a full-scale tone clamped with the
       right sign, reset in mid-frame, random initial state.
     - FFT, CW overflow corner case
     - 1, 2
   * - ``pfb``
     - Ingest and filter bit-exact against the filter formula, circular
       shift, frame numbers, gaps mid-hop and on a hop boundary,
       one-polarization beats, mode changes 4,096 to 768 and back with no
       bank read and written in one clock.
     - review findings 1 and 7
     - 1 to 4
   * - ``requant``
     - Gain formula bit-exact, bank swap, tuser, single-clock stalls at
       M = 4,096 with no drop, long stalls with whole-frame drops.
     - review finding 2
     - 1, 2
   * - ``ring_mem``
     - Ring bytes and segment table against the model, early close at a mode
       change, nothing dropped at 100 clocks of latency, window refusal, 4 KB
       rule, error response, reset in mid-traffic.
     - ring writer, memory manager
     - 1, 2
   * - ``ring_trig``
     - The ring with the memory manager and a trigger driver. Every refusal
       reason in order, the segment count at M = 768 and 4,096 on both sides
       of the quota, token levels against a bucket model every clock, spans
       older than the ring, a span that follows the writer, a span that wraps
       the ring end, two instances on
       one segment, a scaled span with a trial delay, a span cut at its quota
       by an early close at an epoch change, a ring stop in mid-span, a dump
       read error that faults the ring and releases the span,
       and a trigger whose slot the writer reserves next at each clock offset
       from 40 before to 4 after the segment end, with both outcomes required.
       A request lost at the sifter's full trigger queue must be refused in
       the next clock. Every packet's header and bytes are checked against the
       stream, and no frame may be dropped.
     - review finding 5, triggers, pins, tokens, dumps
     - 1, 2
   * - ``mem_fault``
     - Fault cause per owner. A window refusal of one instance and an error
       response of another (on a read and on a write), and both for one
       instance, are swept across each other's clock, and each owner's causes
       are checked, with at least one trial in which they meet.
     - memory manager faults
     - 1
   * - ``regs``
     - Reset values, read and write, W1C, counters, held load-port write,
       every refusal reason with loads from the test's own formula, the
       fetch-bound refusal, window overlap at instance commit, ring enable and
       mode commit, the quota-cut refusal with pinned counts driven by the
       test, trigger status, token level, dump and kurtosis flag counters and
       the dump done interrupt driven by the test, a commit restart that waits
       for the block boundary of the ring samples driven by the test, a commit
       that changes no restart field and leaves the stream running, a stop
       during the wait, accesses in the first clock after reset, back-to-back
       accesses, random initial state.
     - review finding 6, second-review cases 2 and 3
     - 1 to 3
   * - ``regs_header``
     - The C register header agrees with the register package in every offset
       and field.
     - register header
     - 1
   * - ``detect``
     - Power and integration for four contexts against the model, excision of
       invalid and gap frames, and the last sample of a stream at a stop, a
       restart and a mode change, passed on in full when its frames are
       complete and dropped when a mode change cuts them.
     - detector and integrator
     - 1, 2
   * - ``normalize``
     - Running statistics against the model and the ring tile layout in
       memory, with SK on and off over windows of 256, 512 and 1,024 samples,
       bounds that change between windows, zero-DM on and off at C = 48 and
       96, flag lookups two clocks after their request, lookups of other
       instances, flag events, readiness held back to closed windows, 66
       windows with lookups during the stream, a restart during a window
       test, and one window of C = 4,096 at one beat per clock.
     - normalizer
     - 1, 2
   * - ``dedisp``
     - Delays and dedispersed sums bit-exact from the ring contents, with
       samples of SK-flagged windows read as 0 from a flag source in the
       testbench, jobs of nearly equal size, random fetch stalls of odd and
       even length with no accumulator half read and written in one clock,
       read decisions 1 to 3 clocks after the request, lane-op throughput.
       Seeds 4 and 13 check the fetch-heavy case (N_DM = 1, a delay of 4,095,
       C = 16) against its admission charge, seed 19 prints the same case at
       C = 128, seed 10 runs the bounded-wait assertion with saved credit,
       seed 14 the largest bottom delay with delay entries of 65,535, seed 15
       a restart during a drain and seed 16 a read error while an earlier job
       drains.
     - engine, SK zeroing, review finding 4, second-review cases 1, 4 and 6
     - 1 to 19
   * - ``boxcar``
     - Peaks, stale-row markers and records against the integer model of the
       boxcar stage, with pulses injected into the drain beats. Seeds 1 to 4
       run plain streams, and seeds 5 to 8 run two instances, one restarted
       with a stale job in its drain, whose earlier rows still make their
       peaks ahead of the stream end. Every block is started one block before
       its first row, and in seeds 5 to 8 commits land in between.
     - boxcar stage, second-review case 6
     - 1 to 8
   * - ``sifter``
     - Queues, quota and queue drops and trigger requests against a
       clustering model, from a stream of peak events with per-instance
       settings. Seeds 3 and 6 cut a block by a restart, whose clusters are
       dropped at the stream end, and seeds 5 and 6 restart an instance
       while its block end closes clusters and commit settings after the
       engine has started the next block.
     - sifter, candidate queues
     - 1 to 6

Top-level tests
---------------

Every top-level test runs with the port checks of ``rtl/cor_top_checks.sv``,
which ``cor_top`` instantiates outside synthesis. They check every handshake
at the ports of the block. A valid stays high with a stable payload until
ready on the memory channels, both streams and the control port. Every valid
and ready output is low in reset and in the first clock after it. The n-th
write data burst has the length of the n-th write address, and read data
ends with last on the final beat of its burst. A write response or read
data carries only an ID that has a write or read outstanding, counted per ID,
and a write response comes only after the data of its burst. Bursts are
INCR of full beats, stay inside a 4 KB page and carry the IDs of the memory
port table, and the outstanding reads and writes stay within the caps of the
port and of each client. The control port answers OKAY, once per accepted
access and one access of each kind at a time. A dump packet carries one
instance ID and full byte enables.

.. list-table::
   :header-rows: 1
   :widths: 20 54 18 8

   * - Test
     - Checks
     - Covers
     - Seeds
   * - ``top_smoke``
     - Register ID, M = 256 with a model prototype, a tone, frame numbers and
       tuser.
     - end to end
     - 1, 2
   * - ``top_chan_accuracy``
     - Every size against the double-precision model, printing dBc, and the
       8-bit output within 1 LSB of the model's requantization.
     - -60 dBc target
     - 1 to 8
   * - ``top_reconstruct``
     - NumPy 4/3 synthesis bank on the 8-bit output at M = 768 and 4,096,
       printing the in-band SNR.
     - 40 dB target
     - 1, 2
   * - ``top_cw_overflow``
     - Full-scale CW tone without scaling, saturation flags in tuser and
       ``FFT_SAT_FLAGS``, values clamped.
     - CW overflow corner case
     - 1, 2
   * - ``top_gaps``
     - Gaps mid-hop and on a hop boundary, one-polarization beats, flagged
       frames, counters and logs.
     - gap corner case, review finding 7
     - 1, 2
   * - ``top_mode_change``
     - 4,096 to 768 and 768 to 4,096 mid-stream with continuous input, old
       frames exact, exactly 12 invalid frames, first new hop at 3 or later.
     - mode change corner case, review finding 1
     - 1
   * - ``top_mode_search``
     - A mode change from 1,024 to 256 channels with an instance running
       (N_f = 4). The commit's hop row is chosen so that the old stream ends
       on a whole row tile. Both streams' filterbank rings against the
       integer model within one code, the last old-mode sample included,
       ``START_FRAME`` of both streams and ``EXCISED_COUNT``.
     - last old-mode sample at a mode change
     - 1, 2
   * - ``top_output_drops``
     - M = 4,096 with ``tready`` high and with single-clock stalls and no drop,
       long stalls with whole-frame drops counted.
     - review finding 2
     - 1
   * - ``top_ring``
     - Ring contents and slot order against the model at 100 clocks of
       latency with backpressure, ``RING_DROP_COUNT`` 0.
     - ring writer
     - 1, 2
   * - ``top_ring_fault``
     - An error response on the second segment, the fault bit and interrupt,
       and the memory written before the fault.
     - ring fault
     - 1
   * - ``top_reset``
     - Reset in mid-traffic, an access in the first clock after reset not
       accepted, normal operation after, a random initial state.
     - reset rules
     - 1, 2
   * - ``top_search_pulse``
     - 26 dispersed pulses of widths 1 to 128 frames over the DM range,
       injected at a matched-filter S/N of 10 (see Pulse S/N and DM grid in
       the interface). Each width is searched by an instance whose step
       moves the bottom of the band by the pulse's width, with N_t from 2 to
       16 for widths of 16 frames and more. Each recovered DM within one trial
       of the pulse's trial position, and its S/N within 5% of the
       floating-point model either way, printing the count within one trial
       and the worst of both. Every candidate matches the integer model.
     - search target
     - 1 to 5, 11, 12
   * - ``top_search_warmup``
     - Two pulses at S/N 10 in the first block searched after the shortest
       warm-up that covers the normalizer's blank samples (k_n = 8, two
       blocks). The S/N within 5% of the floating-point model, which seeds
       the trial statistics at every warm-up block, and between 4 and 13.
     - statistics seeding
     - 1, 2, 3
   * - ``top_search_sk``
     - SK and zero-DM on at M = 768 (C = 384), a broadband burst that flags
       every channel of one SK window high and two steady tones that flag
       their channels low in every window. ``SK_FLAG_COUNT`` and every
       candidate against the integer model, a pulse outside the burst found
       and one inside the flagged window missed, which the model without SK
       finds.
     - SK and zero-DM
     - 1, 2
   * - ``top_search_four``
     - Four instances at once, each with its own integration, DM grid and
       threshold, every candidate list against the integer model.
     - instance isolation
     - 1, 2
   * - ``top_search_rate``
     - Full input rate at admitted load with the ring writer running, no
       dropped sample and every block searched at the block rate, including
       the review's N_DM = 14 case at 97% load and N_DM = 1 at C = 16.
     - throughput target, review findings 3 and 4
     - 1, 2
   * - ``top_search_rate_4096``
     - Full input rate at M = 4,096 with four instances at 99.4% of the load
       limit, the ring writer running and one instance dumping 1 MB segments,
       for six blocks of every instance. No dropped frame or ring frame, no
       fault, every block searched at the block rate, at least one segment
       dumped. It prints the engine's busy fraction and the memory traffic
       (bytes, bursts and peak outstanding transactions, the ring's share).
     - throughput target
     - 1
   * - ``top_search_admission``
     - Every refusal reason, commits in mid-traffic and window overlaps.
     - second-review cases 2 and 3
     - 1, 2
   * - ``top_search_pins``
     - The admission run with a pinned span, its dump and the first review's
       quota-cut sequence.
     - review finding 6
     - 1, 2
   * - ``top_dump_span``
     - Two instances pin overlapping spans that wrap the ring end while a
       third is reconfigured. The pinned counts in ``TRIG_STATUS``, a quota
       cut accepted and a quota raise refused while the segments are held,
       a shared segment dumped by the second instance after a whole pass of
       the writer, every header word and data byte against the model and the
       channel stream, round-robin order, random and long ``tready`` stalls
       with ``RING_DROP_COUNT`` 0 and every block searched at the block rate.
     - ring wrap and pin corner cases, review finding 6, dump backpressure
     - 1, 2
   * - ``top_dump_tokens``
     - A burst of triggers one block apart against a bucket that refills two
       tokens in 1.5 block periods, with refusals by ``TRIG_TOKENS`` and the
       trigger numbers of the accepted spans, refill time from empty against
       the rate, a lowered depth cutting the level, ``TRIG_QUOTA``, an empty
       bucket, ``TRIG_BUSY`` while a span is held, ``TRIG_NO_SLOT`` for a
       span already overwritten and ``TRIG_RING_OFF`` after a ring stop.
     - token buckets, refusal codes
     - 1, 2
   * - ``top_dump_edges``
     - Triggers whose oldest slot is the writer's next segment, with the ring
       enabled at three offsets within the segment, each span's first pinned
       slot within the writer's position and its data intact, and a span
       across a change to M = 768 with an early-closed segment, segments
       starting inside a frame and a cut at the pin quota.
     - review finding 5, header at M = 768
     - 1, 2
   * - ``top_dump_faults``
     - An error response on a dump read (marked zero beats, the packet at
       full length, the ring fault and the released span), a restart and a
       fault of the instance holding a span, which is still dumped, and a
       ring stop while a packet is sent.
     - dump errors, ring stop
     - 1, 2
   * - ``top_search_history``
     - Record prefetches behind unanswered write-backs with delayed
       responses, record order at the memory port, and candidates across
       blocks.
     - boxcar history
     - 1, 2
   * - ``top_search_queue``
     - A full queue, counted drops, then every candidate popped, with the
       level, order and content checked.
     - candidate queue
     - 1, 2
   * - ``top_search_reset``
     - Reset with instances running and an access right after it, then a
       normal run against the model.
     - reset rules
     - 1, 2
   * - ``top_iso_fault``
     - Error responses on one instance's filterbank writes, record reads,
       record writes or window fetches in mid-stream, one kind per seed and
       two instances at once in seed 5. The faulted instance stops with
       cause 2 and its own interrupt, makes no burst once its issued
       transactions have completed, its queue keeps the candidates of its
       finished blocks, and after a clear and a commit its restarted stream
       matches the model. The other instances match the model over the whole
       stream, and the channel stream and the ring bytes match the model.
     - fault isolation
     - 1 to 5
   * - ``top_iso_config``
     - One instance changes its DM grid, then its threshold, boxcar shift and
       sifter settings, then its integration and channel decimation, each
       commit landing right after the engine has started one of its blocks.
       Each change must apply from the next block, and only the last one
       restarts the stream, at its next block boundary, against a per-block
       model. A reference pass, whose commits repeat the active values, gives
       the other three instances' candidates, which must be equal word for
       word and arrive within one block period.
     - configuration isolation
     - 1, 2
   * - ``top_iso_mode``
     - A mode change from 4,096 to 768 channels while a job of instance 0
       runs. Every instance restarts at the first frame of the new mode, the
       job in progress is dropped, no record, fetch or candidate of the old
       mode follows the restart, and the candidates of the new mode match the
       model.
     - mode change corner case, restart at a mode change
     - 1, 2
   * - ``top_iso_flood``
     - One instance at 100 times its block quota of candidates or more while
       three others search dispersed pulses, run once with and once without
       the flood. The others' candidate latency from the end of their block
       is printed for both runs, may grow by at most one block period, and
       their candidates are equal in both runs and match the model.
     - flood target
     - 1, 2


The isolation tests use these harness commands of ``dv/tb/tb_top.sv``. An
error rule gives an error response to the bursts of one direction, one ID and
one address range, after letting a number of them through, and counts the
bursts it matched, so a rule with an OKAY response checks that no such burst
was issued. A read group watch counts an instance's jobs by the groups of its
window fetches. A candidate watch pops the candidates of chosen instances and
logs each with the clock at which the instance interrupt rose and the ADC
beat count of that clock, from which the check takes the latency from the end
of the candidate's block.

``top_search_rate_4096`` is the longest test. It runs 2.0 million clocks,
which took 309 seconds in Verilator and 189 seconds in the other simulator on
an otherwise idle 8-core machine, and its generator takes 1 to 3 minutes to
write the 1.85 million input beats. It runs in the faster simulator only
(``sims=`` in its ``test.cfg``), to keep ``.ci/run`` within its time aim, while
both simulators run the same harness and design in ``top_search_rate``. Both
simulators passed it when it was first run.

Other checks
------------

================  =============================================================  ==============
Target            Check                                                          Status
================  =============================================================  ==============
``make lint``     Verilator and slang on every shipped file list, no warning     built
                  without a written waiver
``make elab``     synthesis reads the whole design and finds no unintended       built
                  latch, loop, undriven or multiply driven net
``make test``     every test above in both simulators                            built
``make mutants``  one-line faults from ``dv/mutants/mutants.tsv``, each caught   built
                  by its test or proved equivalent, at most two waived
``make synth``    the whole design synthesized at full size and timed at the     built
                  slow corner, outside CI
coverage          90% of lines and branches, and every cover point below         not built yet
``make pnr``      routed netlists with no DRC violation or negative slack at     not built yet
                  both corners, equivalence to the RTL, gate-level smoke test
================  =============================================================  ==============

Run time
--------

``.ci/run`` must finish within 30 minutes on 8 cores, where it runs 6 jobs,
and stops at 120 minutes on machines of 2 cores. It prints its own run time,
and the test runner prints the time of every build and run. From the times
that the runner logged for every top-level test and most unit tests on a
shared 8-core machine under heavy load, ``make test`` takes about 3,800
seconds of builds and runs: the Verilator build of the top testbench about
300 seconds, a top-level run 3 to 100 seconds, a unit run a few seconds.
That is about 11 minutes at 6 jobs and 32 minutes at 2 jobs, ahead of lint,
elaboration and the mutants. The whole of ``.ci/run`` has not been timed in
one run.

A test can run on some simulators only, through the key ``sims=`` of its
``test.cfg`` (for example ``sims=verilator``), which the runner announces at
the start of each run. No test needs it at the figures above, so every test
runs on both simulators. The first candidates, should the budget tighten, are
the tests with the longest runs in Verilator, ``top_search_reset``,
``top_output_drops`` and ``top_search_pulse``.

Targets
-------

===============================================================  ======================
Target                                                           Test
===============================================================  ======================
channel output within -60 dBc of the double-precision model      ``top_chan_accuracy``
reconstruction at 40 dB SNR or better in band, M = 768 and       ``top_reconstruct``
4,096
pulses at S/N 10 within one DM trial, S/N loss at most 5%        ``top_search_pulse``
flooded instance: others' latency grows at most one block,       ``top_iso_flood``
nothing lost
full input rate at admitted load, ring writes on, zero drops     ``top_search_rate``,
                                                                 ``top_search_rate_4096``
===============================================================  ======================

Not built yet
-------------

These tests and proofs are planned and have no folder yet.

.. list-table::
   :header-rows: 1
   :widths: 18 60 22

   * - Test
     - Checks
     - Covers
   * - ``ring_dump``
     - Packet format, header fields, a segment closed early, tkeep, tid,
       round-robin between instances, stalls on ``tready``.
     - second-review case 5
   * - ``top_flood``
     - One instance flooded at 100 times its candidate quota, the others'
       candidate latency grows by at most one block and they lose nothing.
     - isolation target
   * - ``top_trigger_wrap``
     - A trigger span that wraps the ring end, dump packets and header fields
       against the model.
     - ring wrap corner case, second-review case 5
   * - ``top_pins``
     - Two instances pinning overlapping segments while a third is
       reconfigured, and the quota-cut sequence of the first review.
     - pin corner case, review finding 6
   * - ``top_restart``
     - Commit restarts and a mode change with jobs in flight at the top
       level, no results from the discarded job, no ring write before its
       reads end.
     - second-review case 6
   * - ``top_fault_window``
     - A window violation and an overrun fault at the top level, and two
       instances faulting in one clock with different causes.
     - fault causes 1 and 3

Each property below is to be proved at small sizes with SymbiYosys and also
written as a concurrent assertion that runs in simulation. A bounded proof
states its depth, and an undecided proof fails. None is built yet.

=================  ============================================================
Proof              Property
=================  ============================================================
``formal_frames``  every input sample enters exactly the frames its hop implies
``formal_wait``    an instance with a ready job and a credit that is not
                   negative is granted before any other is granted twice
``formal_window``  no burst leaves its owner's window
``formal_pins``    the writer never writes a pinned segment, and pins stay
                   within quota
``formal_queue``   candidate queues lose, duplicate and reorder nothing
=================  ============================================================

Cover points
------------

The coverage run, once built, must hit each of these.

* Every channel count, and mode changes in both directions between 768 and
  4,096, and a full mode change before the first sample.
* A gap mid-hop, a gap on a hop boundary, a one-polarization beat.
* Saturation in the filter, in every FFT stage and in the requantizer.
* A frame dropped whole at the output FIFO, and a frame that just fits.
* A segment closed early, the ring wrapping, a frame dropped from the ring.
* Every commit refusal reason of an instance and of a mode commit, and every
  ring enable refusal.
* Every state transition of an instance and every fault cause.
* A table data write held by a pending commit, and a gain or delay write held
  until the epoch change.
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
* A stale drained row at a restart and at a fault.
* A record split at 4 KB, and a record prefetch waiting for a write response.
* An error response for every memory client.
* A reset in mid-traffic and an access in the first clock after it.
