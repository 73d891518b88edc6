Coriander-FRB test plan
=======================

Every test is self-checking and runs in both simulators on the fixed seeds
of its ``test.cfg``, with assertions on. Expected values come from the
transaction-level NumPy model in ``dv/model`` or from an independent
implementation inside the test, never from the design. A test lives in
``dv/tests/<name>/`` and ``make test`` runs them all. A test that cannot run,
or whose check cannot parse its input, fails. Tests that fail in the current
tree are listed with their reasons in ``dv/known_failures.txt``.

Every test below has its folder under ``dv/tests/``.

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
       scheduler simulation of ``dv/model/tests/test_search_sched.py``, the
       SK flags, zero-DM rounding and engine zeroing of
       ``dv/model/tests/test_kurtosis.py`` against plain-loop rules, and the
       tree mode of ``dv/model/tests/test_tree.py``: plan entries against
       hand-packed bytes, each plan fault rule, the executor against a
       per-sample loop, the reference builder's plans (entry counts and state
       area sizes printed, halving, a dispersed pulse found in the float and
       integer runs), the job split of the C = 1,024, N_DM = 2,048 case, the
       tree load, and the late payment and the time limit of tree jobs in
       the scheduler.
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
       rule, error response, reset in mid-traffic, a stop 0 to 12 clocks after
       a segment move followed by a new enable that writes from the ring
       base.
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
   * - ``ring_dump``
     - The dump mover against a packet model: packets ending inside a beat
       (tkeep and tlast), tid, random and long ``tready`` stalls, error
       responses marked on their beats, refused reads, the window closing
       and opening in mid-packet, a packet that ends while a read is still
       unanswered, resets in mid-packet, a command in the first clock after
       reset, and the throughput at 100 clocks of memory latency.
     - dump mover
     - 1 to 5
   * - ``mem_fault``
     - Fault cause per owner. A window refusal of one instance and an error
       response of another (on a read and on a write), and both for one
       instance, are swept across each other's clock, and each owner's causes
       are checked, with at least one trial in which they meet. Then one
       write of each filterbank writer gets an error response, which must
       carry the writer's ID and fault only its own instance.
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
       accesses, the write and read slots filled behind held responses with
       no ready following ``bready`` or ``rready`` within a clock, gain and
       delay data writes held from the mode change done until a later epoch
       change, a delay data write held while the engine holds delay writes
       after the epoch change and a gain write let through then, an instance's candidate event in the clock of its status clear
       (kept) and one clock before it (cleared), random initial state. With
       tree mode accepted: the tree load against the test's own formula at
       every channel count and the specification's example (9,367,424),
       ``COMMIT_RANGE`` for R below N_DM, ``COMMIT_PLAN`` after ``COMMIT_NF``
       at the M in force and at a pending mode change's M, DM0 and DMSTEP
       unchecked, mode commits refused for a running tree configuration in
       force or accepted for its restart and accepted when they keep C, the
       restart on a change of each tree field, ``FAULT_PLAN`` and
       ``TREE_FAULT`` from the plan fault input and their rank against each
       memory cause in the same clock, a plan fault ignored while idle or
       faulted and one during a pending commit, and the tree saturation
       count, whose saturation is checked on an 8-bit counter of the same
       module and increment width.
     - review finding 6, second-review cases 2 and 3
     - 1 to 3
   * - ``regs_tree_off``
     - The register block as ``cor_top`` builds it (``TREE_ENABLE`` at 0).
       Every commit with ``TREE_MODE[0]`` set is refused with
       ``COMMIT_RANGE``, whatever its other fields, while the tree
       registers, the plan fault input and the saturation count work.
     - tree mode refusal of the shipped build
     - 1
   * - ``regs_header``
     - The C register header agrees with the register package and the
       enumerations of ``cor_pkg`` in every offset, field position, field
       width and value, with no macro missing or extra. The register offsets
       and candidate word fields of this interface agree with the header, and
       the header compiles as C11 without warnings.
     - register header
     - 1
   * - ``regs_window_hold``
     - The register block's checks against every configuration that can be
       in force. A second instance's window overlapping a window held for a
       restart is refused with ``COMMIT_WINDOW_OVERLAP``, a ring enable
       inside it is refused, and a mode commit whose M a held N_f does not
       divide is refused with ``COMMIT_NF``. While a mode change from 768 to
       1,024 channels, or back, is pending, an instance commit must suit both
       M (``COMMIT_NF``, ``COMMIT_WINDOW_SIZE``). A mode commit before the
       previous one's epoch change is refused with ``COMMIT_BUSY``.
     - review finding 10 (second-review case 3)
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
       test, and one window of C = 4,096 at one beat per clock. Restarts
       while the old stream's last full tile waits for its write: held by the
       old stream's reads in the first half with another C after the
       restart, with its mean still being formed, across a stop, across a
       window move, and overtaken by the next stream's first tile. A stream
       whose variance is 0 or 1 at the first sample after an excised start.
     - normalizer
     - 1, 2
   * - ``normalize_overrun``
     - A stream of C = 16 that runs two tiles past the ring while its oldest
       unread block stays 0. Exactly one overrun, raised once the tile of
       sample 16,384 is complete, and every beat of the tiles before it
       written once and against the model, with none after it.
     - overrun fault
     - 1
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
       drains. Seeds 20 and 21 commit a new DM grid in the clock of a block's
       first grant and one clock after it, and check that every job of the
       block uses one grid and that the block configuration handed to the
       boxcar stage is the engine's own. Seeds 22 and 23 swap the delay bank
       while an old-stream job reads its delays and restart each instance up
       to 1,030 clocks later, check every old-stream row against the old
       table and every new-stream row against the new one, and write a third
       table into the old bank as soon as the engine's delay hold allows.
     - engine, SK zeroing, delay bank at a mode change, review finding 4,
       second-review cases 1, 4 and 6
     - 1 to 23
   * - ``dedisp_charge``
     - Every job run of the ``dedisp`` seeds against its admission charge,
       timed from the end of the job before it, leaving out clocks in which
       the drain held every bank. A run over its charge fails, and the first
       job after a wait for a ready block or a restart is printed only.
     - admission charge, review finding 4
     - 1 to 21
   * - ``boxcar``
     - Peaks, stale-row markers and records against the integer model of the
       boxcar stage, with pulses injected into the drain beats. Seeds 1 to 4
       run plain streams, and seeds 5 to 8 run two instances, one restarted
       with a stale job in its drain, whose earlier rows still make their
       peaks ahead of the stream end. Every block is started one block before
       its first row, and in seeds 5 to 8 commits land in between. Seed 9
       drains two instances of 24 trials back to back with every beat
       offered at once and a memory latency of exactly 100 clocks, and fails
       if the drain takes more than 16 clocks per trial after the first
       block. Seed 10 starts with a blank block followed by noise and
       compares the S/N of the first searched block with the model.
     - boxcar stage, second-review case 6
     - 1 to 10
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
   * - ``top_mode_inflight``
     - A mode change from 4,096 to 256 channels, with ``SWAP_DELAY`` and a
       new delay table that differs from the old one in every channel, lands
       while the engine searches the old stream's last ready block (C =
       4,096, eight trials in one job of about 131,000 clocks, dispersed
       pulses in that block). Seed 1 places the change while the job still
       fetches, seed 2 while it computes its last channel blocks, and seed 3
       while it drains, three trials before its end. The old stream's
       candidates must equal the model's for its whole blocks plus those of
       one cut block closed up to some drain position, with the sums taken
       exactly from the ring. Every boxcar record must equal the model's
       record of the block that this outcome allows for its trial, so a row
       summed with the wrong delay table fails. The new stream must start at
       F0 and its candidates must match the model with the new table. The
       log names the case each seed reached.
     - restart at a mode change with a job in progress, delay bank at the
       mode change
     - 1, 2, 3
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
   * - ``top_search_mix``
     - Full input rate at M = 256 with a one-trial instance (N_DM = 1, C = 256)
       beside three fetch-heavy instances (bottom delays near 4,096, 273 row
       tiles a window, N_DM = 14 at C = 64 and 32, and N_DM = 65 in two jobs a
       block at C = 16), at 99.68% of the load limit by the test's own
       admission formula, with the ring writer running and the one-trial
       instance dumping. No dropped frame or ring frame (counters and the
       channel stream against the model), no fault, and ``BLOCK_COUNT`` at
       eight checkpoints and at the end of the input within the blocks ready,
       less those whose readiness lies within the scheduler model's longest
       wait for this mix, one job of every other instance and 2,500 clocks.
       Candidates against the model, each dumped span against the model's walk
       and the channel stream, and ``TRIG_REFUSED_COUNT``. Seed 1 dumps five
       spans of 8 or 9 segments at 46.0 to 46.7 bytes a clock inside packets
       while the fetch takes 0.06 to 0.08 beats a clock. Seed 2 dumps one span
       of 39 segments (64 KB) while the fetch-heavy instances search: 40.8 to
       42.2 bytes a clock (0.64 to 0.66 beats) over about 61,000 clocks, 624
       dump reads of 4 KB with at most 2 outstanding, the fetch at 0.32 beats a
       clock and the read data channel at 0.98. Seed 2 fails the block rate
       (listed in ``dv/known_failures.txt``). The sifter's event buffer peaks
       at 1 of 32 entries in both seeds.
     - throughput target, dump bandwidth, sifter event buffer
     - 1, 2
   * - ``top_search_admission``
     - Every refusal reason, commits in mid-traffic and window overlaps, and
       a tree mode commit refused with ``COMMIT_RANGE`` in the shipped build.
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
       their candidates are equal in both runs and match the model. The
       sifter's event buffer peaks at 1 of its 32 entries in both seeds and
       both simulators.
     - flood target
     - 1, 2

   * - ``top_tree_rate``
     - Full input rate at the load limit with two tree instances on the
       reference builder's plans beside two direct instances, the ring writer
       running and the one-trial direct instance dumping. Seed 1 runs at
       M = 256 (C = 16 with N_DM = 64 and C = 32 with N_DM = 128), seed 2 at
       M = 4,096 (C = 256 with N_DM = 256 and 512). The loads come from the
       test's own formulas, equal the model's and ``LOAD``, and their sum lies
       within 1% below ``LOAD_LIMIT``. No dropped frame or ring frame, no fault,
       ``TREE_FAULT`` 0, ``BLOCK_COUNT`` at every checkpoint within the blocks
       ready less those within the scheduler model's longest wait with tree
       jobs, one job of every other instance and 3,500 clocks. Every candidate
       against the model (the tree executor and the boxcar stage with the
       sweep and the per-trial warm-up), each injected pulse found, and each
       dumped span against the span of a queued candidate and the channel
       stream.
     - throughput target in tree mode
     - 1, 2
   * - ``top_tree_charge``
     - Tree job charges seen at the memory port. A job starts at the first
       read of its plan entries and ends at its last row write, or, where its
       last entries are roots, 10 clocks after the last read data of its
       state rows. Per block, the sum of its jobs' clocks must stay within the
       sum of their nominal charges, and the clocks per entry of every job,
       of row jobs and of root jobs are printed. Seeds 1 and 2 run reference
       plans at C = 32 with N_DM = 128, C = 64 with N_DM = 256, C = 16 with
       N_DM = 256 and C = 128 with N_DM = 256, beside two direct instances,
       one of them dumping, with all four filterbank writers running at 100
       clocks of memory latency. Seed 3 runs the review's case, C = 64 and
       N_DM = 1,024 at N_t = 11, at 100.0% of the load limit beside three
       small direct instances. No drop, no fault, every block searched at the
       block rate.
     - review finding T4
     - 1, 2, 3
   * - ``top_tree_slow``
     - At M = 256 a tree instance T with a legal slow plan beside a direct
       instance V (C = 16, N_DM = 1). In seed 1 every entry of T reads the
       row that the entry before it wrote (6,000 rows and 1,024 roots at
       N_t = 15, 84% of the engine), and in seed 2 every eighth entry does
       (1,000 rows and 64 roots at N_t = 16, 12%). V must lose nothing: no
       fault, ``BLOCK_COUNT`` at every checkpoint within the scheduler model's
       wait with T's jobs at their four-times limit, and its candidates equal
       to the model's. T must either keep up, with every block searched, or
       fault alone with ``FAULT_PLAN`` and rule 6 at the first entry of a job
       in ``TREE_FAULT``. The jobs that the memory port shows are printed.
     - review finding T3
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

The tree tests add two commands. ``mem_load`` stores the beats of a file of
address and data lines in the memory model, which places a plan in an
instance's window before the commit. ``traffic_watch`` logs every burst of up
to four address ranges with the clocks of its address, its last read beat or
its write response, from which a check times an instance's tree jobs.

``top_tree_rate`` seed 2 runs at M = 4,096, where a tree trial is searched only
from its fourth block of 262,144 clocks, so it runs about 1.4 million clocks.
``top_tree_charge`` seed 3 runs about 720,000 clocks for three blocks of the
review's tree instance.

``top_search_rate_4096`` is the longest test. It runs 2.0 million clocks,
which took 309 seconds in Verilator and 189 seconds in the other simulator on
an otherwise idle 8-core machine, and its generator takes 1 to 3 minutes to
write the 1.85 million input beats. It runs in the faster simulator only
(``sims=`` in its ``test.cfg``), to keep ``.ci/run`` within its time aim, while
both simulators run the same harness and design in ``top_search_rate``. Both
simulators passed it when it was first run.

Other checks
------------

==================  =============================================================  ==============
Target              Check                                                          Status
==================  =============================================================  ==============
``make lint``       Verilator and slang on every shipped file list, no warning     built
                    without a written waiver
``make elab``       synthesis reads the whole design and finds no unintended       built
                    latch, loop, undriven or multiply driven net
``make test``       every test above in both simulators, with coverage counted     built
                    in Verilator
``make coverage``   90% of lines and branches of the RTL, and every cover point    built
                    below (see Coverage)
``make mutants``    one-line faults from ``dv/mutants/mutants.tsv``, each caught   built
                    by its test or proved equivalent, at most two waived
``make synth``      the whole design synthesized at full size and timed at the     built
                    slow corner, outside CI
``make formal``     the SymbiYosys proofs of ``doc/formal.rst``                    built
``make pnr``        routed netlists with no DRC violation or negative slack at     built, 5 of 12
                    both corners, equivalence to the RTL, gate-level smoke test    units pass
==================  =============================================================  ==============

Coverage
--------

``make test`` builds every Verilator testbench with line coverage and with
the checker modules of ``dv/tb/cor_cover_*.sv``, which the bind files
``dv/tb/cor_cover_bind.sv`` and ``dv/tb/cor_cover_bind_search.sv`` place into
the design (the options are ``coverage_build`` and ``coverage_run`` in
``tools/sim.cfg``, added by the runner's ``--coverage``). The RTL files are not
changed for it. Each run writes ``coverage.dat`` into its own folder beside
``sim.log``, and the runner deletes an older one before the run starts.
The other simulator counts no coverage, so its runs add nothing to it.

``make coverage`` (``dv/coverage.py``) merges the data of the last ``make
test`` and prints lines and branches per RTL file and in total, then the
count of every cover point of the table below with the tests that reached it.
It fails if lines or branches are below 90% in total, if a run folder has no
data file or one it cannot parse, if an exclusion matches nothing, or if a
cover point is missing or was never hit. A cover point that no test reaches
yet is listed in ``dv/coverage_unreached.txt`` with the reason and the test
that would reach it. The script prints such a point as "not reached (listed)"
and does not fail on it, fails if a listed point was hit after all, and still
fails on every other point at 0. It writes every line and branch that
was not hit to ``build/coverage/uncovered.txt``. The coverage of a run that
failed is still merged, and the script names such runs.

The figures cover every file under ``rtl/`` except the macros' simulation
models in ``rtl/asap7/``. Points are merged over instances, so a line of a
module counts once however often the module is instantiated. Code that a
generate condition leaves out of every build has no points and is not
counted.

* A line is a source line that Verilator attributes to a block of statements.
  It counts as hit only when every block on it ran at least once.
* A branch is one arm of a decision: the arm of each ``if`` and ``else if``,
  the ``else`` arm whether it is written or not, each case item including
  ``default``, and each side of a ``?:`` operator. Verilator reports the arms
  of ``if`` chains and ``case`` items as line points with the arm's kind, and
  an unwritten ``else`` and the sides of ``?:`` as branch points, and the
  script counts both kinds as branches.

Expression and toggle coverage are not measured. Exclusions are listed, each
with its reason, in ``dv/coverage_exclusions.txt``, one file or line range
per row. Module files without any point, which hold only wiring or
assertions (``cor_top_checks.sv``, for example) or are compiled by no
coverage build, are named by the report.

``make coverage`` on the Verilator runs of the whole ``make test`` (160
runs) measured 98.4% of lines (3,272 of 3,325) and 96.9% of branches (2,309
of 2,383), and every cover point of the table below was reached except
``cover_credit_top`` and ``cover_credit_bottom``, which are listed with their
reasons in ``dv/coverage_unreached.txt``. The report prints a listed point as
not reached without failing, and fails on a listed point that is hit, so the
list cannot outlive its reason. The cover property ``cover_commit_fetch`` is
counted by the report but is not a point of the test plan, and no test reaches
it.

Run time
--------

``.ci/run`` runs ``make lint``, ``make elab``, ``make gen-check``, ``make
test``, ``make coverage``, ``make formal`` and ``make mutants`` in turn, with
8 jobs on a machine of 8 cores or more and one job per core on a smaller one.
It goes on past a failing target, prints the time of each target and of the
whole run, and ends with one line ``N passed, N failed``, in which the runs of
the test runner and of the mutation runner are added to the other targets,
each counted once. It must finish within 30 minutes on 8 cores and within 120
minutes on 2 cores. The mutants run without coverage.

The test runner gives each build one job slot per compile thread and each run
one slot, and keeps the total at the job count, so that memory stays within
the machine. Builds start first, the one with the largest source list first.
That build gets half the jobs as compile threads (4 of 8), and every other
build gets 2 (``--build-jobs``). Runs follow, those of the tests with the
longest time limit and cycle count first. A run that passes its time limit is
stopped together with every process that it started.

Every top-level test runs on one Verilator build of ``tb_main``. The
write-back watcher of ``top_search_history`` sits in ``tb_main`` and watches
only when a test gives ``+history_watch``, so that test needs no build of its
own. The other simulator compiles the design at the start of each run, about
5 seconds for ``tb_main`` on a lightly loaded machine. It can keep a compile
for later runs, but not for a run that starts from a random state, which every
test with a ``dut=`` key does, so each run compiles again (see
``tools/sim.cfg``).

``make mutants`` runs each fault's test on the simulator that
``tools/sim.cfg`` marks for mutants, which needs no separate build, and stops
the test at its first failing seed. A kill is a failing check script, a
failure line in the simulator's log or a missing pass line. A refused compile
counts as no build, and a crash or a time-out as an error.

Verilator compiles the model's own code at ``-O1`` instead of its default
``-Os`` (``tools/sim.cfg``). The large evaluation functions of the inlined
design, such as one of about 13,000 lines for each of the four normalizers,
compile about five times faster at ``-O1``.

The figures below were measured piece by piece on the shared 8-core machine,
with the load average at the time given. Processor time is given where the
load made the wall time a poor measure. The figures before come from the last
whole ``.ci/run`` on a clean clone with an empty ``HOME``, at a load average
of 15 to 28 and with every build on 2 threads.

==========================================  =====================  ==========================================
Step                                        Before                 After
==========================================  =====================  ==========================================
Verilator build of ``tb_main`` with         2,593 s on 2 threads   251 s on 2 threads at a load of 15 to 19,
coverage                                                           341 s of processor time and 2.1 GB of
                                                                   memory at most (at ``-Os``: 1,642 s on 8
                                                                   threads at a load of 20 to 33, 1,553 s
                                                                   of processor time, 4.2 GB)
Verilator build of ``tb_dedisp`` with       544 s on 2 threads     72 s on 1 thread at a load of 15, 56 s
coverage                                                           of processor time (at ``-Os``: 140 s,
                                                                   123 s of processor time)
Verilator build for ``top_search_history``  2,298 s                none, the test runs on ``tb_main``
Verilator run of ``top_search_history``,    54.3 s at ``-Os``      55.2 s, both at a load of 16
seed 2, processor time
Verilator run of ``top_search_queue``,      31.3 s at ``-Os``      35.7 s, both at a load of 15
seed 1, processor time
``make mutants``                            613 s with 8 jobs,     436 s with 2 jobs at a load of 17, of
                                            one Verilator build    which 349 s of runs for the clean
                                            for each row           baselines and 479 s for the 36 rows
compile of ``tb_main`` in the other         about 5 s a run        about 5 s a run, unchanged
simulator
==========================================  =====================  ==========================================

The builds were measured with the build command of ``make test`` run alone,
and the mutants with ``make mutants`` at 2 jobs. A run of ``top_smoke`` and
three seeds of ``dedisp`` wrote the same coverage data at ``-O1`` as at
``-Os``, and ``top_smoke`` the same channel output. Verilator groups the C++
into one compile unit for each build thread, and the summed memory of a build
of ``tb_main`` on 4 threads at ``-O1`` is estimated at under 3 GB, not
measured. A run of ``tb_main`` in the other simulator takes about 0.6 GB, so
4 runs beside a build of 4 threads stay far within the machine's 23 GB.

Verilator's ``-fno-inline`` was tried on ``tb_main`` at ``-Os``. It cuts the
C++ from 86 MB in 104 files to 59 MB in 653 files and its compile from about
1,550 to about 770 seconds of processor time, but the runs of ``top_smoke``
and ``top_search_queue`` took 53% and 27% more processor time (5.3 against
3.4 s, 55 against 43 s), so it is not used.

These are estimates from summed times, not measured runs. The builds and runs
of the last ``make test`` added up to 24,998 seconds at its load. Without the
second top-level build, with the other builds shortened as the two measured
above, and with the Verilator runs 5% longer, they come to about 19,200
seconds, which is about 2,400 seconds at 8 jobs. With ``make mutants`` at
about 200 seconds at 8 jobs (its clean ``normalize`` test and that test's
rows run one after another) and the other targets at about 160 seconds,
``.ci/run`` is estimated at about 2,750 seconds on 8 cores at that load, over
the 30 minutes. The same work on 2 cores is estimated at about 170 minutes,
over the 120 minutes at which CI stops there. Both would fit if an idle
machine ran each job 1.6 times as fast as the loaded one, as it did the run
of ``top_smoke`` in the other simulator (10 against 16 seconds), but this was
not measured for the whole suite.

The last whole ``.ci/run``, on a clean clone with an empty ``HOME`` after these
changes, took 2,904 seconds with 8 jobs and passed (371 passed, 0 failed). The
machine ran synthesis, three layouts and the netlist runs beside it, at a load
average of 12 to 20.

=====================================  ==========================================
Step                                   Time
=====================================  ==========================================
``make lint``                          54 s
``make elab`` and ``make gen-check``   8 s
``make test``                          2,595 s, 19,320 s of builds and runs
build of ``tb_main``                   235 s on 4 threads
``make coverage``                      6 s
``make formal``                        70 s
``make mutants``                       171 s, 36 rows
whole ``.ci/run``                      2,904 s
=====================================  ==========================================

The 19,320 seconds of builds and runs come to about 161 minutes at 2 jobs
under that load. No run on 2 cores was made.

A test can run on some simulators only, through the key ``sims=`` of its
``test.cfg`` (for example ``sims=verilator``), which the runner announces at
the start of each run. The key takes a simulator's section name in
``tools/sim.cfg`` or one of its roles, such as ``product`` for the other
simulator. Only ``top_search_rate_4096`` uses it. With coverage,
the longest Verilator runs measured so far are those of ``top_search_sk``
(215 and 218 seconds a seed), ``top_iso_fault`` (137 to 212 seconds),
``top_dump_faults`` and ``top_dump_edges`` (153 to 177 seconds), and these
are the first candidates for shorter runs or
for the other simulator alone, should the budget need it.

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

Formal proofs
-------------

``make formal`` proves each property below with SymbiYosys on the unit that
owns it, and the same property runs as a concurrent assertion in simulation.
``doc/formal.rst`` gives each proof's wrapper, assumptions, engine, depth and
run time. Every proof but ``formal_wait`` has a cover task that must reach the
cases its checks are written for.

=======================  =======================================================
Proof                    Property
=======================  =======================================================
``formal_frames``        every input sample enters the hop row, word and lane
                         its position implies, once, across mode changes and
                         gaps
``formal_frames.hist``   every tap of every frame reads the hop row and bank
                         that its branch implies, never the bank being filled,
                         across mode changes
``formal_wait``          an instance with a ready job and a credit that is not
                         negative is granted before any other is granted twice
``formal_window.write``  no write burst leaves its owner's window or a 4 KB
                         page
``formal_window.read``   no read burst leaves its owner's window or a 4 KB page
``formal_pins.seq``      the writer's current and reserved segments are never
                         pinned
``formal_pins.walk``     pins stay within the quota of their span
``formal_queue``         candidate queues lose, duplicate and reorder nothing
=======================  =======================================================

Corner cases and their tests
----------------------------

The corner cases of the requirements and the checks that no single test
above is named for are made by these tests. The last column says where a
check is not made at the top level.

.. list-table::
   :header-rows: 1
   :widths: 30 26 44

   * - Case
     - Tests
     - Limit
   * - Dump packets, headers and the round robin between instances
     - ``ring_dump``, ``top_dump_span``
     - None. ``top_dump_span`` includes a segment closed early.
   * - A trigger span wrapping the ring end
     - ``top_dump_span``, ``ring_trig``
     - None.
   * - Two instances pinning overlapping segments while a third is
       reconfigured
     - ``top_dump_span``, ``top_search_pins``
     - None. ``top_dump_span`` holds a shared segment with the second
       instance while the writer passes every other segment.
   * - Restart of an instance
     - ``top_iso_mode``, ``top_iso_config``, ``dedisp``, ``boxcar``
     - No top-level test checks that the ring is not written before the
       discarded job's reads end.
   * - Window violation, overrun, and two owners faulting in one clock
     - ``mem_fault``, ``normalize_overrun``
     - Reached at unit level only, because no accepted configuration makes
       the design issue a burst outside its window, and an overrun at the
       top level needs the window reads of a block held off for about 16,384
       instance samples, over a million clocks.

Cover points
------------

Each cover point is counted by a cover property or a covergroup bin of the
checker modules ``dv/tb/cor_cover_*.sv``, which the coverage build binds into
the design. ``make coverage`` prints the count of each name below with the
tests that reached it, and fails if any is 0. A point is counted where it
happens in the design, so a unit test that drives the unit reaches it as well
as a top-level test. The report also lists the cover properties that the
table does not name, such as ``cover_commit_fetch``, which counts the reserved
code ``COMMIT_FETCH`` and must stay 0.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Cover point
     - Counted by
   * - Every channel count
     - ``cg_mode.cp_mode.channels_256``, ``cg_mode.cp_mode.channels_512``,
       ``cg_mode.cp_mode.channels_768``, ``cg_mode.cp_mode.channels_1024``,
       ``cg_mode.cp_mode.channels_1536``, ``cg_mode.cp_mode.channels_2048``,
       ``cg_mode.cp_mode.channels_3072``, ``cg_mode.cp_mode.channels_4096``
   * - Mode changes in both directions between 768 and 4,096, and a full mode
       change before the first sample
     - ``cover_mode_4096_to_768``, ``cover_mode_768_to_4096``,
       ``cover_mode_before_first_sample``
   * - A gap mid-hop, a gap on a hop boundary, a one-polarization beat
     - ``cover_gap_mid_hop``, ``cover_gap_hop_boundary``, ``cover_onepol``
   * - Saturation in the filter, in every FFT stage and in the requantizer
     - ``cover_pfb_sat``, ``cg_sat.cp_stage.stage[0]``,
       ``cg_sat.cp_stage.stage[1]``, ``cg_sat.cp_stage.stage[2]``,
       ``cg_sat.cp_stage.stage[3]``, ``cg_sat.cp_stage.stage[4]``,
       ``cg_sat.cp_stage.stage[5]``, ``cg_sat.cp_stage.stage[6]``,
       ``cg_sat.cp_stage.stage[7]``, ``cg_sat.cp_stage.stage[8]``,
       ``cg_sat.cp_stage.stage[9]``, ``cg_sat.cp_stage.stage[10]``,
       ``cg_sat.cp_stage.stage[11]``, ``cg_sat.cp_stage.stage[12]``
       (``stage[0]`` is the radix-3 stage and its twiddles), ``cover_req_sat``
   * - A frame dropped whole at the output FIFO, and a frame that just fits
     - ``cover_frame_dropped``, ``cover_frame_just_fits``
   * - A segment closed early, the ring wrapping, a frame dropped from the ring
     - ``cover_ring_close_early`` (at a mode change), ``cover_ring_close_stop``
       (at a ring stop), ``cover_ring_wrap``, ``cover_ring_drop``
   * - Every commit refusal reason of an instance
     - ``cover_commit_busy``, ``cover_commit_range``, ``cover_commit_load``,
       ``cover_commit_delay``, ``cover_commit_step``, ``cover_commit_nf``,
       ``cover_commit_window_size``, ``cover_commit_window_overlap``,
       ``cover_commit_quota``
   * - Every refusal reason of a mode commit
     - ``cover_mode_commit_busy``, ``cover_mode_commit_nf``,
       ``cover_mode_commit_window_size``
   * - Every ring enable refusal
     - ``cover_ring_enable_range``, ``cover_ring_enable_window_size``,
       ``cover_ring_enable_overlap``, ``cover_ring_enable_quota``
   * - Every state transition of an instance
     - ``cover_inst_idle_to_running``, ``cover_inst_running_commit``,
       ``cover_inst_running_to_idle``, ``cover_inst_running_to_faulted``,
       ``cover_inst_faulted_to_idle``
   * - Every fault cause, and two owners faulting in one clock with different
       causes
     - ``cover_mem_fault_window``, ``cover_mem_fault_axi_resp``,
       ``cover_normalize_overrun``, ``cover_two_faults_mixed``
   * - A table data write held by a pending commit, a gain or delay write
       held until the epoch change, and a delay write held by the engine after
       it
     - ``cover_table_write_held``, ``cover_gain_delay_write_held``,
       ``cover_delay_write_engine_held``
   * - A status event and its W1C write in one clock
     - ``cover_inst_event_w1c``, ``cover_global_event_w1c``
   * - A pop of an empty queue, a pop and a push in one clock, a full queue
     - ``cover_pop_empty``, ``cover_queue_push_pop``, ``cover_queue_full``
   * - A block quota drop, and a queue drop
     - ``cover_quota_drop``, ``cover_queue_drop``
   * - Every trigger refusal
     - ``cg_trig.cp_reason.ring_off``, ``cg_trig.cp_reason.inst_off``,
       ``cg_trig.cp_reason.busy``, ``cg_trig.cp_reason.quota``,
       ``cg_trig.cp_reason.tokens``, ``cg_trig.cp_reason.no_slot``,
       ``cg_trig.cp_reason.fifo_full``
   * - A pin walk meeting the writer's reservation, two instances on one
       segment, a span clipped at its start, a span waiting for the writer, a
       span cut at its quota
     - ``cover_pin_meets_reservation``, ``cover_pin_shared``,
       ``cover_span_clipped``, ``cover_span_waits_writer``, ``cover_span_cut``
   * - A stall of the dump stream
     - ``cover_dump_stall``
   * - A scheduler fallback grant to the highest credit, and credits at both
       bounds
     - ``cover_sched_fallback``, ``cover_credit_top``, ``cover_credit_bottom``
   * - Unequal job sizes, and a fetch-bound job
     - ``cover_job_unequal``, ``cover_job_fetch_bound``
   * - A delay of exactly 4,096 samples
     - ``cover_delay_4096``
   * - Accumulator stalls of odd and even length
     - ``cover_accum_stall_odd``, ``cover_accum_stall_even``
   * - A stale drained row at a restart and at a fault
     - ``cover_stale_row_restart``, ``cover_stale_row_fault``
   * - A record split at 4 KB, and a record prefetch waiting for a write
       response
     - ``cover_record_read_split``, ``cover_record_write_split``,
       ``cover_prefetch_wait``
   * - An error response for every memory client
     - ``cg_error.cp_client.ring``, ``cg_error.cp_client.filterbank_0``,
       ``cg_error.cp_client.filterbank_1``, ``cg_error.cp_client.filterbank_2``,
       ``cg_error.cp_client.filterbank_3``, ``cg_error.cp_client.record_write``,
       ``cg_error.cp_client.window_fetch``, ``cg_error.cp_client.record_read``,
       ``cg_error.cp_client.dump``
   * - A reset in mid-traffic and an access in the first clock after it
     - ``cover_reset_mid_traffic``, ``cover_access_after_reset``
