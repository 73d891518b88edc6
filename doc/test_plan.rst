Coriander-FRB test plan
=======================

Every test is self-checking and runs in both simulators on the fixed seeds
of its ``test.cfg``, with assertions on. Some runs of the top-level tests
run in ``make release-test`` instead of CI (see Run time). Expected values
come from the
transaction-level NumPy model in ``dv/model`` or from an independent
implementation inside the test, never from the design. A test lives in
``dv/tests/<name>/`` and ``make test`` runs them all. A test that cannot run,
or whose check cannot parse its input, fails. The checks that fail in the
current tree are listed by test, seed and check name in
``dv/known_failures.txt`` (see Known failures).

Every test below has its folder under ``dv/tests/``. The engine and tree
executor benches (``dedisp``, ``dedisp_tree``, ``tree_smoke`` and
``tree_exec``) take their memory clients from one model,
``cor_tb_mem_model`` in ``dv/tb/cor_tb_mem_pkg.sv``, with random decision
delays and latencies, caps on bursts in flight, refusals and error
responses. Each bench plugs its own refusal and error rules into it.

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
       integer runs), the channel delay error of the builder's plans against
       round(sweep u(c)) at the reference sizes and at every testbench's plan
       size, checked against impulses through the executor, the job split of
       the C = 1,024, N_DM = 2,048 case, the tree load, and the late payment
       and the time limit of tree jobs in the scheduler.
       ``dv/model/tests/test_stokes.py`` reproduces the cross
       products' kept columns against their budget from every pair of low
       operand bits, checks the truncated array against the full one, the
       product and term extremes, the rounding of U and V, the sign of V for
       a quarter-period lag through the channelizer, the zero mean of U, V
       and Q for unpolarized noise, the error against double precision, and
       the 38-bit sums with their scaling.
     - reference model, review finding 3, full-Stokes arithmetic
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
       base. An enable written back while the ring is still stopping, with
       the write responses held 300 and 1,500 clocks, written inside the
       frame and just after its end, and after a fault inside a frame, must
       wait for the stop, clear the table only with the buffer empty and
       every write answered, and start slot 0 in segment 0. Every request of a direct client gets one decision, passed or
       refused. The tree clients: row writes and reads inside the window
       with the IDs of the port table, bursts past the window end, in another
       window, across 4 KB and in a disabled window refused, never issued and
       faulting their owner with the window cause, a refused write's beats
       taken and dropped, error responses on each, a client table that
       empties, each of the tree and record clients alone reaching its cap,
       and every client flooding beside the ring at 16 B per clock with the
       ring losing nothing, no cap passed and every read beat checked at its
       own client while the memory returns IDs in random order.
     - ring writer, memory manager
     - 1, 2
   * - ``ring_mem_pace``
     - The pace that the caps allow at 100 clocks of memory latency, with the
       ring at 16 B per clock and the dump reader flooding: row entries
       (17 read beats in 2 or 3 bursts, one plan burst per 32 entries, one
       8-beat row write) with the filterbank writers at 0.25 beats per clock
       and idle, against K_row = 24 clocks per entry, and roots (the same
       reads and a 5-beat record read and write-back) against K_root = 56.
     - tree clients, record clients
     - 1
   * - ``ring_trig``
     - The ring with the memory manager and a trigger driver. Every refusal
       reason in order, the segment count at M = 768 and 4,096 on both sides
       of the quota, token levels against a bucket model every clock, spans
       older than the ring, a span that follows the writer, a span that wraps
       the ring end, two instances on
       one segment, a scaled span with a trial delay, a span cut at its quota
       by an early close at an epoch change, a ring stop in mid-span, a ring
       enable written back while a stalled dump packet holds the stop, which
       must still release the span and clear the table, a dump
       read error that faults the ring and releases the span,
       and a trigger whose slot the writer reserves next at each clock offset
       from 40 before to 4 after the segment end, with both outcomes required.
       A request lost at the sifter's full trigger queue must be refused in
       the next clock. Tree-mode requests, whose spans and verdicts come from
       ``dv/model/cor_model/trigger.py``, take the sweep in place of the DM
       grid on both sides of the quota at M = 768 and 4,096 and with the
       largest sweep of 8,191 samples, a request with a sweep but the tree bit
       clear takes the grid, and an accepted tree span's headers are checked.
       Every packet's header and bytes are checked against the
       stream, no frame may be dropped, and the span must be held at every
       beat of its packets.
     - review finding 5, triggers, pins, tokens, dumps, tree span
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
       are checked, with at least one trial in which they meet, also for a
       tree write refusal against a tree read error. Row bursts of both tree
       clients for every instance, inside the window with an error response
       and past its end, must be passed or refused once, carry the tree ID
       and length or never reach the port, and fault only their instance with
       the right cause. Then one write of each filterbank writer gets an error
       response, which must carry the writer's ID and fault only its own
       instance.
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
       every channel count and the specification's example (11,856,384),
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
     - The register block with ``TREE_ENABLE`` at its default of 0, a build
       without tree mode (``cor_top`` sets it to 1). Every commit with
       ``TREE_MODE[0]`` set is refused with ``COMMIT_RANGE``, whatever its
       other fields, while the tree registers, the plan fault input and the
       saturation count work.
     - tree mode refusal of a build without it
     - 1
   * - ``regs_header``
     - The C register header agrees with the register package, the
       enumerations of ``cor_pkg`` and the plan fault rules of
       ``cor_tree_pkg`` in every offset, field position, field width and
       value, with no macro missing or extra. The register offsets, the
       candidate word fields, the fields of the tree registers and the rule
       numbers of Plan faults in the interface specification agree with the
       header, and the header compiles as C11 without warnings.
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
   * - ``cross``
     - The four truncated cross products and the Q, U and V terms of one
       channel against the model, on the corner cases of
       ``dv/tests/cases/cross_corner.txt`` (product and term extremes, the
       products' error extremes under several high parts, half-way V and Q
       values of both signs) and 12,000 random cases per seed, driven with
       random gaps and resets, every case checked once and in order.
     - full-Stokes cross products
     - 1, 2
   * - ``stokes``
     - The Stokes output unit against its cycle model
       (``dv/model/cor_model/stokes_stream.py``), every beat and flag exact,
       at the rate limit and beyond it, with stalls, cuts and restarts. The
       case ``cut_burst`` (M = 512, N_f 4, 2, 16 and 1, the N_f = 4 context
       cut 3 clocks after its eighth beat) fills the N_f = 1 merge buffer to
       three beats, ``cut_pair`` (M = 256, N_f 1, 2, 16 and 16) cuts two
       contexts in consecutive clocks in mid-sample, and ``cut_first_sample``
       cuts a stream's first sample after one or more beats, after a reset
       and on a stream count that an earlier stream with fewer channels had.
     - full-Stokes output unit
     - 1 to 3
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
       Seed 24 restarts an instance while the engine still sees the old
       stream's ring count. Seeds 25 to 28 are the charge cases below. Seed
       29 resets the engine for one clock in mid-search, and seed 8 for
       three clocks.
     - engine, SK zeroing, delay bank at a mode change, review finding 4,
       second-review cases 1, 4 and 6
     - 1 to 29
   * - ``dedisp_charge``
     - Every job run of the ``dedisp`` seeds against its admission charge,
       timed from the end of the job before it, leaving out clocks in which
       the drain held every bank. A run over its charge fails, and the first
       job after a wait for a ready block or a restart is printed only. At
       100 clocks of memory latency, seed 25 puts the one-trial jobs of one
       instance between the fetch-heavy jobs of 33 and 32 trials of another
       for 8 blocks, and seed 26 alternates jobs of 19 trials, whose compute
       and fetch clocks are both near 2,457, with one-trial jobs of 16
       channels that compute for 64, the largest first-window cost that the
       charge allows. Seeds 27 and 28 run one-trial blocks of 32 and 16
       channels with short windows back to back, which the memory latency
       holds back.
     - admission charge, review finding 4
     - 1 to 21, 25 to 28
   * - ``tree_exec``
     - The tree executor alone against the model's executor. A scheduler
       model grants jobs split as the interface says, a memory model behind
       the read and write clients answers with random latency (to 400 clocks
       for writes), random gaps and refusals of bursts outside the window, and
       a window fetch model fills the window buffer halves from the ring
       samples as the fetch places them, zeroing flagged SK windows and
       filling samples before the stream with noise. Every root row, every
       row write in plan order, the state area at the end of each block and
       the saturation counts are compared bit for bit. The memory model fails
       any read of a state row issued before the response of an earlier
       write that overlaps it. Seed 1 runs a reference plan at C = 64 beside a
       random plan of one 16-channel block, seed 2 a plan whose every entry
       reads the row of the entry before under long write latency and a plan
       that saturates, seed 3 rules 1 to 5 at chosen entries with several
       broken at once (lowest rule, entry, rows of earlier entries only),
       seed 4 the four-times limit on a legal plan that chains every row, at
       its own charges, and on a job charged 40 clocks, and a row write
       outside the window followed by a restart that reads that row, seed 5
       kills in
       mid-traffic and a read error while another instance runs, seed 6 a
       reset in mid-traffic and a job in the first clock after it. No burst
       of a killed instance may be taken after its kill. Seeds 7 and 8 check
       every block against the sum of its jobs' nominal charges at 100 clocks
       of latency on the reference plans of C = 64, N_DM = 64 and C = 256,
       N_DM = 256, and print the clocks per entry. Seed 9 ends a window
       after the one slot that entry 0 writes, so that entry 1's read of the
       row's slot of the block before is the first burst outside it, must be
       refused and must stop the instance, which then restarts with the full
       window while another instance runs, and a third instance gets an
       error response to a row write, must stop and then restarts. Seed 10
       takes a leaf load in one clock of twenty and kills two instances, each
       in the first clock after the grant of a chosen job in which a leaf
       load of the instance waits, so that the load must be withdrawn, and
       then runs both again in full. An entry of the killed instance may
       already be issued with its leaf in the half whose load is withdrawn,
       and its leaf copy must then be closed, or its source slot never fills
       and the sums of every instance wait behind it until the watchdog
       stops the run. Seed 11 runs three blocks of the reference plan at
       C = 1,024 and N_DM = 2,048 (R = 19,477 on the band of seed 1, 100
       jobs a block, 32 of them ending at their 64th root, rings of up to 8
       slots, row offsets up to 28,671 and a state area of 14,680,064
       bytes) at 100 clocks of latency. Every one of the 52,287 row writes
       and 24,576 root rows, the state area after each block and each
       block's clocks against its charge are checked. The blocks take
       383,511 to 426,508 clocks, 0.57 to 0.63 of their charge of 676,512
       (19.7 to 21.9 clocks per entry).
     - tree executor, review findings T1, T3 and T5
     - 1 to 11
   * - ``tree_smoke``
     - Bring-up of the tree executor alone against a plan evaluated in the
       testbench by the Arithmetic rules: a small tree over three blocks with
       a halved sum, row sources read back across block boundaries and samples
       before the start, a chain of doublings that saturates and reads each
       row just written, a leaf channel beyond C (rule 1), a job held by a
       slow leaf load and stopped at four K_block although four times its
       charge is far less (rule 6, at exactly 16,384 clocks), a restart while
       row writes are in flight with no read, write or leaf load of the
       instance after the kill, stale root rows and the table emptied before
       the block runs again in full, and a refused row write followed by a
       clean run, with random backpressure. It does not compare with the
       reference model.
     - tree executor, review finding T5
     - 1, 2
   * - ``dedisp_tree``
     - Tree jobs through the engine's scheduler, fetcher, window buffer,
       accumulator bank and drain, with plans of the reference builder and
       every root row compared with the model's executor, sweep included, and
       ring positions before the stream holding data that the leaves must
       read as 0. Seed 1 runs a tree instance of 150 trials at C = 32 whose
       blocks split into jobs of 256 entries, of 24 roots and of 64 roots, on
       a load of 0, and checks every nominal charge at the grant and every
       late payment max(0, E - N) at the job end against the credit, with E
       measured in the testbench from the job's start, the later of its grant
       and the end of the direct job before it. No job of seed 1 runs longer
       than its charge, so its late payments are all 0 (see
       ``dedisp_tree_late``). Seed 2 mixes a tree and a
       direct instance, whose rows are checked against the direct sums. Seed
       3 holds the row writes once one is unanswered, restarts the tree
       instance while a row waits for its request, and checks that no read or
       write burst of it is handed on after the kill,
       that no job of its new stream is taken while an old-stream write is
       unanswered, and that the new stream's blocks are searched in full.
       Seed 4 stalls a tree job's reads until it is stopped exactly 4 max(N,
       K_block) clocks after its start with rule 6 and its first entry, while
       a direct instance goes on. Seed 5 restarts a tree instance of 150
       trials while its root rows are on their way to the accumulator bank,
       and checks the new stream's rows in full. Every seed checks that the
       oldest sample a tree instance reports never passes 256 b - 768 of the
       job it runs. SK flags are not set in this test.
     - engine with tree jobs, plan rule 6, restart of a tree instance,
       review finding T3 at engine level
     - 1 to 5
   * - ``dedisp_tree_late``
     - The bench, generator and check of ``dedisp_tree`` on one more case: a
       tree instance alone at C = 32 and N_DM = 129 on a load of 0, at 100
       clocks of memory latency, whose blocks end with a job of one root
       entry charged K_root = 56 clocks that runs about 250. Every charge and
       late payment is checked against the credit as in seed 1 of
       ``dedisp_tree``, and every root row against the model's executor, so
       the late payment must reach the credit before the charge of the next
       block's first job.
     - late payment
     - 6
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
       compares the S/N of the first searched block with the model. Seeds 11
       and 12 give the drain beats tree sweeps and put a pulse in every
       block. Seed 11 runs sweeps of 0, 255, 256, 257, 1,500 and 8,191
       samples beside a direct instance at a warm-up count of 14, so the
       longest warm-up lasts 46 blocks, and seed 12 restarts a tree instance
       and then changes its DM grid. In both, each trial must stay in
       warm-up for W + ceil(sweep / 256) blocks, every peak's sample must be
       its time less the sweep, and the peak event must carry the sweep. The
       peaks and the final records are also checked against the boxcar on
       tree roots of ``dv/model/cor_model/tree_exec.py``, whose S/N may differ
       by 1% from the design's table, so a row on the threshold or on a width
       tie is only counted. Seed 13 runs ``BOX_SHIFT`` 23, then 24 from a
       commit, 27 and 31 beside an instance at shift 2, and checks the records
       and events against the integer and project models.
     - boxcar stage, second-review case 6, tree warm-up and peak time,
       scale shifts of 24 and more
     - 1 to 13
   * - ``sifter``
     - Queues, quota and queue drops and trigger requests against a
       clustering model, from a stream of peak events with per-instance
       settings. Seeds 3 and 6 cut a block by a restart, whose clusters are
       dropped at the stream end, and seeds 5 and 6 restart an instance
       while its block end closes clusters and commit settings after the
       engine has started the next block. Peaks of instances 1 to 3 carry a
       sweep that differs from trial to trial, and every trigger request must
       carry its cluster's best peak's sweep. Each seed must reach a trigger
       whose best peak is not its cluster's last.
     - sifter, candidate queues, tree sweep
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
access, and holds at most two writes and one read beyond each waiting
response. A dump packet carries one
instance ID and full byte enables.

Where a test matches candidates against the model and states no rule of its
own, each model candidate needs a design candidate within one trial of its
DM, within its best peak's width in time, within a factor 2 in width and
with its S/N within the S/N tolerance of 5%. A candidate whose S/N lies
within that tolerance of the threshold may be missing or extra. The S/N is
not bit-exact, so two peaks of one cluster whose S/N lie within the tolerance
can trade places as its best peak. Once every plain match is made, a model
candidate that is still unmatched is therefore matched through any other
peak of its cluster within the tolerance of its S/N.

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
   * - ``top_ring_reenable``
     - ``RING_CTRL`` written 0 in the ring's second slot while the memory
       holds the ring's write responses, then 1 while ``RING_STATUS[0]`` is
       still 1, with the responses given 300 clocks (M = 1,024 and 256) or
       1,500 clocks (M = 1,024 and 256) later. The enable is accepted and the
       ring reads running throughout. The old ring only completes the frame
       in progress. Slot 0 starts in segment 0 at offset 0 no sooner than
       1,024 clocks after the last old response, ``RING_SLOT`` and the
       current segment read 1 until then and 0 in slot 0, and the new ring
       matches the model. Ring configuration writes right after the stop
       completes are ignored.
     - ring enable while stopping
     - 1 to 4
   * - ``top_lite_pipelined``
     - Control requests back to back with and without response
       backpressure: write apply timing and order, the two write slots and
       the one-entry read slot, one read and one write a clock at full rate,
       reset values and read values against the register map.
     - control port
     - 1, 2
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
       of the pulse's trial position, and its S/N from 5% below to 1% above
       the floating-point model, printing the count within one trial
       and the worst of both. Every candidate matches the integer model.
     - search target
     - 1 to 5, 11, 12
   * - ``top_search_warmup``
     - Two pulses at S/N 10 in the first block searched after the shortest
       warm-up that covers the normalizer's blank samples (k_n = 8, two
       blocks). The S/N from 5% below to 1% above the floating-point model, which seeds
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
       the review's N_DM = 14 case at 98% of the load limit and N_DM = 1 at
       C = 16.
     - throughput target, review findings 3 and 4
     - 1, 2
   * - ``top_search_rate_4096``
     - Full input rate at M = 4,096 with four instances at 99.9% of the load
       limit, the ring writer running and one instance dumping 1 MB segments,
       for six blocks of every instance. No dropped frame or ring frame, no
       fault, every block searched at the block rate, at least one segment
       dumped. It prints the engine's busy fraction and the memory traffic
       (bytes, bursts and peak outstanding transactions, the ring's share).
     - throughput target
     - 1
   * - ``top_search_mix``
     - Full input rate at M = 256 with a one-trial instance (N_DM = 1, C = 256)
       beside three fetch-heavy instances (bottom delays near 4,096, 272 or
       273 row tiles a window, N_DM = 14 at C = 64 and 16, and N_DM = 9 at
       C = 32), at 99.76% of the load limit by the test's own admission
       formula, with the ring writer running and the one-trial instance
       dumping. No dropped frame or ring frame (counters and the channel
       stream against the model), no fault, and ``BLOCK_COUNT`` at eight
       checkpoints and at the end of the input within the blocks ready, less
       those whose readiness lies within the scheduler model's longest wait
       for this mix, one job of every other instance and 2,500 clocks.
       Candidates against the model, each dumped span against the model's walk
       and the channel stream, and ``TRIG_REFUSED_COUNT``. Each instance's ring
       and records are dumped at the end, the records of every trial must match
       bit for bit a search of the ring's own samples, and the candidates must
       match that search as well. Seeds 3 and 8 give the second instance only
       the top 7 trials (fewer than the 8 records that the boxcar stage reads
       ahead) and the one-trial instance a delay of 240 samples, at 99.06% of
       the load limit. In seed 8 that instance reports trial 0 as the best peak
       of a pulse that the model's integer S/N puts at trial 2, 0.06% higher,
       where the floating-point S/N and the search of the design's own ring put
       trial 0 first. Seed 1 dumps four spans of 2 segments at 47.1 bytes a
       clock inside packets with no window fetch beside them. Seed 2 dumps one
       span of 33 segments (64 KB) while the fetch-heavy instances search, with
       the dump reader behind the engine's reads: 28.6 to 28.7 bytes a clock
       (0.447 to 0.448 beats) over about 75,500 clocks, 528 dump reads of 4 KB
       with at most 2 outstanding, the fetch at 0.379 beats a clock and the
       read data channel at 0.84. The oldest ready block waits at most 4,352
       clocks at a checkpoint in seeds 1, 2 and 4, and 8,448 in seeds 3 and 8.
       The sifter's event buffer peaks at 1 of 32 entries in every seed.
       Seed 4 guards the dump reader's lower priority. On the mix of seeds 1
       and 2, with ring segments of 256 KB, the one-trial instance has a strong
       pulse every 250 frames from frame 4,264, each asking for 2,600 frames
       before it, so a dump is in flight from about frame 4,500 (clock 298,000)
       to past the end of the input, while the fetch-heavy instances search
       (two spans of 11 segments, 90,134 beats, 10 requests refused as busy).
       The check requires dump packets from the fourth to the eighth
       checkpoint with no pause longer than 25,000 clocks (12,948 measured).
       With the priority the dump streams 0.475 beats a clock inside its
       packets beside a window fetch of 0.342, and no ready block of a
       fetch-heavy instance is left uncounted at a checkpoint. The seed's
       generator prints the scheduler model's longest waits with every job
       lengthened by one factor: at 10% every wait stays within its allowed
       clocks, and at 20% the waits are 27,393 to 34,939 clocks against
       13,840 to 23,634 allowed. A dump reader served level with the
       window fetch would take about half of the read data channel and
       lengthen the fetch-bound jobs beyond 10%, so the seed is built to fail
       on such a memory manager. It does: on a copy of the design whose read
       port serves the dump reader level with the engine's reads (its low
       client mask cleared), the dump streams 0.666 beats a clock beside a
       fetch of 0.299, instances 2 and 3 fall behind (their oldest ready
       blocks wait 24,832 and 25,856 clocks against 23,634 and 13,840
       allowed) and six block-count checks fail.
       Seed 5 measures a dump while the engine holds 4 or more reads:
       three instances (seed 1's without the
       N_DM = 14, C = 64 one, 49% of the engine) at 250 clocks of memory
       latency, and spans of 600 frames before strong pulses from frame 4,380
       on. Its block waits are printed and not held to the scheduler bound,
       because the port's caps are set for 100 clocks, but every block must be
       searched and no frame dropped.
     - throughput target, dump bandwidth, sifter event buffer, boxcar
       records
     - 1 to 5, 8
   * - ``top_search_admission``
     - Every refusal reason, commits in mid-traffic and window overlaps, and
       tree mode commits refused with ``COMMIT_RANGE`` (R below N_DM) and
       ``COMMIT_PLAN`` (a plan for another channel count).
     - second-review cases 2 and 3
     - 1, 2
   * - ``top_commit_order``
     - 24 rounds a seed, each with the commits of the four instances, a mode
       commit and a ring enable written in a random order, in consecutive
       clocks, a few clocks apart or up to 160 clocks apart, some with write
       response backpressure and with a second commit of an instance in the
       next clock. Shared window pages, a ring window inside an instance
       window, two loads or two pin quotas that fit only alone and a mode
       change that an instance window is too small for make each round's
       outcome depend on the order, and the script checks that every request
       is decided. Each ``STATE``, ``LOAD``, ``CHAN_STATUS``, ``RING_STATUS``
       and ``RING_CTRL`` must match the admission rules applied in bus order.
       One round resets the block while its commits wait and expects the
       reset values.
     - commits close together decided one at a time in bus order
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
     - Reset of 64 clocks (seeds 1 and 2), one clock (seed 3) and two clocks
       (seed 4) with instances and the ring running, an access right after
       it, the reset values, then the channel frames and the candidates of a
       normal run against the model.
     - reset rules
     - 1 to 4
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
   * - ``top_tree_pulse``
     - Dispersed pulses at a matched-filter S/N of 10 searched by one tree
       instance with the reference builder's plan, on the grid rule of Pulse
       S/N and DM grid: widths of 1, 2, 4 and 8 frames at M = 1,024 and
       N_t = 1 (C = 128 and N_DM = 192, C = 128 and N_DM = 128, C = 64 and
       N_DM = 96, C = 128 and N_DM = 48), 16 frames at M = 512 and 32 frames
       at M = 256 (C = 128, N_DM = 48), four pulses each, and 64 and 128
       frames at M = 256 (C = 256, N_DM = 32), two pulses each. Each plan is
       among the largest that admission takes, at 84% to 91% of the limit,
       except the two widest, whose four blocks leave room for one block of
       warm-up beyond W. The ring against the model within two codes, every
       candidate equal to the integer model run on the ring's own samples
       (time, DM, width, peaks and extent, S/N within 2%), every candidate
       time at the top of the band and not negative, each pulse within one
       trial of its position and its S/N from 5% below to 1% above the
       floating-point tree. A miss that the integer model on the same ring makes too is
       printed as a target miss. The check prints the count within one
       trial, the worst trial distance, the loss against the float tree and
       the S/N against the model's direct search on the same samples. Seed 1
       finds 2 of its 4 pulses within one trial (one at 1.31 trials, one
       below the threshold, both in the model too), seed 4 all 4 (worst
       0.58 trials) and seed 7 both (worst 0.47 trials), with the S/N within
       0.34% of the float tree and 0.93 to 1.08 times the direct search's.
       The other seeds have not run yet.
     - search target in tree mode
     - 1 to 8
   * - ``top_tree_roots``
     - A tree instance with several root jobs a block (C = 64 and N_DM =
       256 in four root jobs, C = 32 and N_DM = 320 in six, the last rows
       and the first roots sharing a job), its state area filled with
       random bytes. Every record write-back is logged at the memory port,
       and each trial's record must be written exactly once per block and
       equal, after every block, to the integer model's record of that trial
       run on the ring's samples. Candidates against the same model, and a
       pulse in each root job found inside its own job's trials.
     - review finding T1
     - 1, 2
   * - ``top_tree_refsize``
     - One tree instance with the reference builder's plan at C = 1,024 and
       N_DM = 2,048 (sweeps 0 to 2,047 samples, R = 19,462, 100 jobs a
       block) at M = 1,024 and N_f = 1. The generator takes the smallest N_t
       whose load the admission rule takes, computed with the model (N_t =
       12, load 14,422,016, 95.5% of the limit, blocks of 786,432 clocks
       against a charge of 676,032). The state area of 14,824,448 bytes is
       filled with random bytes. W = 2, and two pulses at S/N 20, at trial
       positions 40.3 and 200.6, lie in block 3, the first that their trials
       search, so the run takes four blocks. Seed 1 gives the pulses two
       samples and seed 2 one. Every record write-back is logged, and each
       of the 2,048 trials' records must be written exactly once per block
       and equal the integer model's record of that trial on the ring's
       samples. The ring, the saturation count and the candidates are
       checked against the same model as in ``top_tree_pulse``, and each
       pulse must be found within one trial of its position with the S/N
       within 5% of the floating-point tree. Both seeds pass on both
       simulators, each finding both pulses at 0.30 to 0.60 trials with
       the S/N within 0.6% of the float tree. The model's direct search is
       not run at this size.
     - review finding T1, search target in tree mode
     - 1, 2
   * - ``top_tree_warmup``
     - A tree instance (C = 32, N_DM = 56, bottom sweeps 0 to 265, warm-ups
       of 2, 3 and 4 blocks) searched in three streams of noise: after its
       start, after a commit that moves its state area (seeds 1 and 3) or
       its plan (seed 2), and after a mode commit that keeps M = 256 with
       every bank swapped. A threshold of 3.9 lets noise make candidates.
       No candidate's best peak lies in its trial's warm-up, every
       candidate equals the integer model run on the stream's ring, no block
       of the first stream is counted after the restart, and each stream's
       first frame is checked. A pulse in the first searched block of the
       largest trials, in the first, second or third stream by seed, is
       found at the model's time, DM and width with a time that is not
       negative.
     - review finding T2
     - 1, 2, 3
   * - ``top_tree_iso``
     - A tree instance beside three direct instances at M = 256. Seed 1
       floods the tree instance (C = 16, N_DM = 64, N_t = 2) at 100 times its
       block quota or more, run once with and once without the flood, and the
       others' candidates must be equal in both runs, match the model and
       arrive at most one block period later. Seed 2 breaks an entry of the
       tree plan (C = 32, N_DM = 32) in memory after the first block, so that
       the second block faults with ``FAULT_PLAN``, rule 3 and that entry in
       ``TREE_FAULT``, and counts the bursts in its window once its issued
       bursts have completed, which must be none. Seed 3 commits a moved
       state area (C = 16, N_DM = 16), then a mode change to the same mode,
       against a pass with a commit of the active values. The restart lands
       at the tree instance's block boundary, the others lose nothing and
       arrive at most one block later, and the tree instance's candidates
       after the mode change match the model on the leaves read back from its
       ring.
     - flood target, fault isolation and restarts with a tree instance
     - 1 to 3
   * - ``top_tree_refused``
     - A tree plan (C = 32, N_DM = 32) whose last rows lie past the window
       faults its instance with ``FAULT_WINDOW`` and ``TREE_FAULT`` 0, and its
       window then sees no burst. After a clear and a commit with the whole
       window, every row beat that the restarted stream writes matches the
       model, slot by slot, and so do its candidates and saturation count.
       The three direct instances beside it match the model and drop nothing.
     - a refused row burst and a restart
     - 1
   * - ``top_tree_leaf_shift``
     - A plan (C = 16, 17 trials) with a leaf source B shifted by 769 faults
       with rule 2 at that entry. The same plan at 768 then runs over the
       rows that the faulted stream left, and every row beat it writes from
       its first block on, where leaf reads reach before the stream's start,
       matches the model, as do its candidates.
     - leaf shift limit
     - 1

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
       N_DM = 1,024, at N_t = 14 and 99.4% of the load limit beside three
       small direct instances. No drop, no fault, every block searched at the
       block rate. In the product simulator every block took 0.50 to 0.79 of
       its charge, jobs of rows only 10.0 to 26.3 clocks per entry and jobs of
       roots only 24.6 to 35.1.
     - review finding T4
     - 1, 2, 3
   * - ``top_tree_slow``
     - At M = 256 a tree instance T with a legal slow plan beside a direct
       instance V (C = 16, N_DM = 1). In seed 1 every entry of T reads the
       row that the entry before it wrote (4,500 rows and 1,024 roots at
       N_t = 15, 84% of the engine), and in seed 2 every eighth entry does
       (1,000 rows and 64 roots at N_t = 16, 15%). V must lose nothing: no
       fault, ``BLOCK_COUNT`` at every checkpoint within the scheduler model's
       wait with T's jobs at their four-times limit, and its candidates equal
       to the model's. T must either keep up, with every block searched, or
       fault alone with ``FAULT_PLAN`` and rule 6 at the first entry of a job
       in ``TREE_FAULT``. The jobs that the memory port shows are printed.
     - review finding T3
     - 1, 2

The tree top-level tests build their instances, plans, preload files and
harness scripts with the tree stimulus module
``dv/tests/top_search_pulse/tree_stim.py``, which lies beside the search
stimulus module and uses it. The isolation tree tests (``top_tree_iso``,
``top_tree_refused`` and ``top_tree_leaf_shift``) add their own steps in
``dv/tests/top_tree_iso/tree_iso_stim.py`` on top of it. Every plan comes
from the reference builder, except the slow plans of ``top_tree_slow`` and
the broken entries that the fault tests write. The tests preload the plan,
and most of them a state area of random bytes, from a file of beats with the
harness command ``mem_load FILE``. ``mem_write_log LOW HIGH FILE`` logs every
write beat stored in an address range with its clock, from which
``top_tree_roots`` compares the record write-backs, and ``top_tree_refused``
and ``top_tree_leaf_shift`` the state rows, with the model. ``traffic_watch`` logs every burst of
up to four address ranges with the clocks of its address, its last read beat
or its write response, from which a check times an instance's tree jobs.

The isolation tests use these harness commands of ``dv/tb/tb_top.sv``. An
error rule gives an error response to the bursts of one direction, one ID and
one address range, after letting a number of them through, and counts the
bursts it matched, so a rule with an OKAY response checks that no such burst
was issued. A read group watch counts an instance's jobs by the groups of its
window fetches. A candidate watch pops the candidates of chosen instances and
logs each with the clock at which the instance interrupt rose and the ADC
beat count of that clock, from which the check takes the latency from the end
of the candidate's block.

``top_tree_rate`` seed 2 runs at M = 4,096, where a tree trial is searched only
from its fourth block of 262,144 clocks, so it runs 1.73 million clocks, which
took 506 seconds with its generator in the product simulator. Its tree
instances are committed once ``CHAN_ACTIVE`` shows M = 4,096, because their
plans' channel count does not suit the M = 256 in force after reset.
``top_tree_charge`` seed 3 runs about 700,000 clocks for two blocks of the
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
                    in Verilator, except the runs of the release target
``make coverage``   90% of lines and branches of the RTL, and every cover point    built
                    below (see Coverage)
``make mutants``    one-line faults from ``dv/mutants/mutants.tsv``, each caught   built
                    by its test or proved equivalent, at most two waived
``make synth``      the whole design synthesized at full size and timed at the     built
                    slow corner, outside CI
``make formal``     the SymbiYosys proofs of ``doc/formal.rst``                    built
``make pnr``        routed netlists with no DRC violation or negative slack at     built, 12 of 12
                    both corners, equivalence to the RTL, gate-level smoke test    units pass
                                                                                   before the tree
                                                                                   mode
==================  =============================================================  ==============

Known failures
--------------

A check script ends a failing run with one line per failed check,
``check failed: NAME (count)``, and a last line with the number of failed
checks, which the counts must add up to. ``dv/known_failures.txt`` lists the
checks that fail in the current tree, one line per test, seed and check name,
each with its reason. An entry holds on every simulator. The runner reports a
failing run as a known failure, which adds nothing to the failed count, only
when the simulator passed, the check script exited 1 with its closing lines,
and every check that failed is listed for that test and seed. Any other
failed check, a seed without an entry, a build, generator or simulator
failure (an error, an assertion or the watchdog), a time-out, a crash and a
check script that ends without its closing lines fail the run. A malformed
line, an entry listed twice, and an entry whose test or seed does not exist
fail it as well. At its end the runner names every entry whose check failed
in none of the runs of its seed that passed or named their failed checks,
without failing the run, so that you can remove the entry once its miss is
gone. The mutation runner reads no list, so every failure is a kill there.

The check names of ``top_search_pulse`` and ``top_tree_pulse`` are given
below. Other check scripts name no checks, so each of their failures is
named ``unnamed``.

======================  =========================================================
Check                   Fails when
======================  =========================================================
``state``               the instance's start frame, block count or state, or in
                        tree mode its load, plan fault, saturation count or drop
                        counts, differ from the model
``ring``                (tree) a ring tile is missing, more than 0.1% of the ring
                        samples differ from the model's normalized samples by
                        more than the tolerance, or the excised count differs
``candidates``          the design's candidates differ from the integer model's,
                        or (tree) a pulse's design candidate is missing or more
                        than one trial away where the integer model on the same
                        ring is not
``counters``            (search) an instance drops candidates or its excised
                        count differs from the model
``searched``            a pulse lies outside the searched blocks
``found:pulseN``        pulse N has no design candidate, in tree mode where the
                        integer model on the same ring has none either
``one_trial:pulseN``    pulse N's strongest candidate lies more than one DM trial
                        from its trial position, in tree mode where the integer
                        model on the same ring misses too
``time``                a pulse's candidate time is off the model's
``snr_loss``            a pulse's S/N falls more than 5% below the
                        floating-point model
``snr_gain``            a pulse's S/N lies more than 1% above the
                        floating-point model
======================  =========================================================

The rule was checked with the CI runs of both tests in Verilator (seeds 1
and 11 of ``top_search_pulse`` and seed 1 of ``top_tree_pulse``), and with
seed 1 of both in the other simulator as ``make release-test`` runs it, in a
clean checkout with this runner and these check scripts. The faults were
planted in copies of the check scripts in that checkout, never in the
product, and each run simulated the design again.

==================================================  ==============================================
Run                                                 Result
==================================================  ==============================================
Both tests as they are                              seed 1 of both known failures
                                                    (``one_trial:pulse3``, and ``found:pulse2``
                                                    with ``one_trial:pulse3``), seed 11 passed,
                                                    1 passed and 0 failed
Seed 1 of both tests in the other simulator         both known failures with the same checks,
                                                    0 failed
Search check comparing the design's candidates      search seed 1 failed on ``candidates`` beside
without their first one with the integer model,     its listed miss, seed 11 failed on
tree check adding 4 to every second ring channel    ``candidates`` (3), tree seed 1 failed on
                                                    ``ring`` beside its two listed misses, 0 passed
                                                    and 3 failed
Both checks of seed 1 without simulator output      both runs failed on the crash of the check
(check-only copies of the tests)                    script, 0 passed and 2 failed
An extra entry for ``ring`` of tree seed 1          known failure, the ``ring`` entry named as not
                                                    seen failing, 0 failed
A list with a line without a seed, a duplicate      four faults named, the runner exits 1
entry and entries for a missing test and seed
==================================================  ==============================================

Coverage
--------

``make test`` builds every Verilator testbench with line coverage and with
the checker modules of ``dv/tb/cor_cover_*.sv``, which the bind files
``dv/tb/cor_cover_bind.sv``, ``dv/tb/cor_cover_bind_search.sv`` and
``dv/tb/cor_cover_bind_tree.sv`` place into the design (the options are
``coverage_build`` and ``coverage_run`` in ``tools/sim.cfg``, added by the
runner's ``--coverage``). The RTL files are not changed for it. Each run writes ``coverage.dat`` into its own folder beside
``sim.log``, and the runner deletes an older one before the run starts.
The other simulator counts no coverage, so its runs add nothing to it.

``make coverage`` (``dv/coverage.py``) merges the data of the last ``make
test`` and prints lines and branches per RTL file and in total, then the
count of every cover point of the table below with the tests that reached it.
It fails if lines or branches are below 90% in total, if a run folder has no
data file or one it cannot parse, if an exclusion matches nothing, or if a
cover point is missing or was never hit. A cover point that no test reaches
yet is listed in ``dv/coverage_unreached.txt`` with the reason and the test
that would reach it, and a point that the specification rules out with the
argument for that. The script prints such a point as "not reached (listed)"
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

``make coverage`` in the last ``.ci/run`` (see Run time), on the Verilator
runs of ``make test`` with the full-Stokes unit tests, measured 98.8% of
lines (4,192 of 4,244) and 97.6% of branches (2,947 of 3,020). The
full-Stokes units reach 100% of lines and branches but for
``cor_detect_cross`` (30 of 35 lines, 6 of 8 branches), whose misses lie in
the elaboration functions that size its reduction. Every cover point of the table below was reached
except ``cover_credit_top`` and ``cover_credit_bottom``, which are listed
with their reasons in ``dv/coverage_unreached.txt``, and
``cover_tree_halved_sat``, which is listed there with the arithmetic that
rules it out and which the proof ``formal_halve`` rules out as well. The
report prints a listed point as not reached without failing, and fails on a
listed point that is hit, so the list cannot outlive its reason. The cover
property ``cover_commit_fetch`` is counted by the report but is not a point
of the test plan, and no test reaches it.

The withdrawal of a waiting leaf load in ``cor_dedisp_tree_issue`` (two lines
and one branch) is reached by ``tree_exec`` seed 10 alone. The only line and
branch of the tree executor that no run reaches is the default arm of the
issue stage's state case, whose four states are all named.

Mutants
-------

``make mutants`` (``dv/mutants/run.py``) applies each row of
``dv/mutants/mutants.tsv`` to a copy of the repository and runs the row's test
on it. The table holds 66 rows, 33 of them in control logic by the table's
rule, drawn by ``dv/mutants/draw.py``, which keeps the whole table half
control. Rows 53 to 67 cover the RTL that changed for the tree mode: the
scheduler (53 and 67), the engine's accumulator and drain (55 and 56), the
tree executor's leaf loader (57 and 58), the memory manager's port (59 and
60), the register block (61 and 62), the boxcar stage's S/N unit (63 and 64),
the sifter (65) and the trigger unit (66). Row 54 left the table because its
fault did not build, and row 67 was drawn in its place with a seed of its
own, because the first seed draws the same line again. Row 55 names
``dedisp_tree`` and not ``dedisp``, because only tree jobs write the root bank
that it faults.

Of the 14 rows over the new and changed RTL (53 and 55 to 67), 7 are in
control logic. A row whose fault no test can catch, because the fault never
shows at the unit's ports, is proved equivalent to the original (see
Equivalence proofs). Its test column still names the test that the fault
survived.

``make mutants JOBS=2`` on the whole table gave the results below on a
machine at a load average near 12, before rows 68 to 78 were drawn. It took
827 s of wall time, and the rows took 931 s of job time, of which rows 53 to
67 took 467 s and their three proofs 364 s.

==========  =====  =========================================================
Result      Rows   Which
==========  =====  =========================================================
killed      51     every row but those below
proved      3      53, 65 and 67, proved equivalent to the original
waived      2      13 and 51, equivalent by argument (see the table)
==========  =====  =========================================================

Row 66 (the trigger unit never reporting its span as held) first survived.
``ring_trig`` now requires the span to be held at every beat of its packets,
and it kills the row.

Full-Stokes rows
~~~~~~~~~~~~~~~~

Rows 68 to 78 were drawn when the full-Stokes units and their unit tests
joined, each draw with a seed of its own, and the table was committed before
any of them ran. Rows 68, 69 and 78 fault the cross multiplier and the Stokes
term unit (test ``cross``), rows 71 to 75 the Stokes output unit (test
``stokes``), row 76 the scheduler (test ``dedisp_tree``) and row 77 the tree
executor's issue stage (test ``tree_exec``). Rows 76 and 77 were drawn over
the whole of ``cor_dedisp_sched.sv`` and ``cor_dedisp_tree_issue.sv``,
because ``draw.py`` cannot limit a draw to changed lines, so neither faults
the late payment or the table count that changed with them. The new table
count statement spans two lines, and ``draw.py`` draws only statements that
fit on one. Row 70 (the compressor's first level filled with zero) left the
table because the simulator refuses a fill literal on an unpacked array, and
row 78 was drawn in its place with a seed of its own. Five of the ten rows
are in control logic.

``python3 dv/mutants/run.py -j 2`` with ``--id`` for each of the ten rows
killed every one. It took 68 s of wall time at a load average near 4 and 116
s of processor time, of which the baselines of ``dedisp_tree`` and
``tree_exec``, which the whole table runs anyway, took 43 s, so the new rows
and the baselines of ``cross`` and ``stokes`` add about 73 s of processor time
to ``make mutants``.

===  ================================  =======  ================  ===============  =================================  ====
Row  Line                              Kind     Operator          Test             Caught by                          Time
===  ================================  =======  ================  ===============  =================================  ====
68   ``cor_detect_cross.sv:57``        control  off by one        ``cross``        assertion in ``cor_detect_cross``  2 s
69   ``cor_detect_stokes_term.sv:71``  data     stuck value       ``cross``        check script                       3 s
71   ``cor_stokes_merge.sv:99``        control  stuck value       ``stokes``       assertion in ``cor_stokes_merge``  7 s
72   ``cor_stokes_merge.sv:180``       control  stuck value       ``stokes``       assertion in ``cor_stokes_merge``  7 s
73   ``cor_stokes_merge.sv:175``       control  stuck value       ``stokes``       assertion in ``cor_stokes_merge``  5 s
74   ``cor_stokes_merge.sv:189``       data     stuck value       ``stokes``       assertion in ``cor_stokes_merge``  6 s
75   ``cor_stokes_pack.sv:114``        data     stuck value       ``stokes``       assertion in ``cor_stokes_pack``   6 s
76   ``cor_dedisp_sched.sv:535``       data     stuck value       ``dedisp_tree``  check script, seed 2               9 s
77   ``cor_dedisp_tree_issue.sv:489``  control  invert condition  ``tree_exec``    assertion in the issue stage       4 s
78   ``cor_detect_stokes_term.sv:94``  data     drop term         ``cross``        check script                       4 s
===  ================================  =======  ================  ===============  =================================  ====

The time is the row's own time in that run. Seven of the ten rows stop at
an assertion of the design before the test's check script runs. Rows 68 and
71 to 75 were therefore run once more on copies that compile the full-Stokes
units with ``SYNTHESIS`` defined, which leaves their assertions out. The
check scripts of ``cross`` and ``stokes`` then caught rows 68, 71, 72, 74 and
75 at seed 1. Row 73 passed all three seeds of ``stokes``. Its fault sets
every close select in the first clock after reset, while no instance is
granted, so no beat moves and no port differs. Only the assertions
``a_select_idle`` and ``a_close_empty`` of ``cor_stokes_merge`` catch it.

The earlier rows over the scheduler and the tree executor, whose files
changed with the late payment and the table count, were run again alone
(``run.py -j 2`` with ``--id`` for rows 45 to 50, 52, 53 and 67). Rows 45 to
50 and 52 were killed, and the proofs of rows 53 and 67 passed in 19 s and 74
s. That run took 123 s of wall time and 191 s of processor time.

Equivalence proofs
~~~~~~~~~~~~~~~~~~

A row whose status is ``proved: PROOF`` names a proof of
``dv/mutants/equiv/proofs.cfg``. ``dv/mutants/prove.py`` runs that proof on
every ``make mutants``, against the copy that holds the row's fault, in place
of the row's test. The row counts only when the proof passes, and a proof
that fails, stays undecided or runs out of time fails the row. You can run
one row alone with ``python3 dv/mutants/run.py --id N``.

A proof instantiates the unit twice in a wrapper of its own, from the
original sources and from the faulty copy, with the same inputs, and holds
reset in the first clock. Each copy is elaborated from a library of its own,
so both keep their module names. The runner lists the unit's registers and
memories, assumes that both copies start from the same state, whatever it
is, and asserts that every register stays equal, except the free registers
of the proof. For those the wrapper states when they agree. SymbiYosys then
proves every assertion by k-induction with Bitwuzla, so a pass holds for
every start state and every input sequence from reset on. The wrappers'
other assumptions are given below.

======  ==================  ========================================  =====  ========
Row     Proof               Unit and size                             Depth  Time
======  ==================  ========================================  =====  ========
53      ``sched_credit``    scheduler, shipped size                   2      65 s
65      ``sifter_close``    sifter, candidate queue depth 4           2      79 s
67      ``sched_desc``      scheduler, shipped size                   1      220 s
======  ==================  ========================================  =====  ========

The times are those of the ``make mutants`` run above.

* Row 53 reads bit 22 of a scheduler credit in place of its sign bit 23.
  From the second clock on, every credit lies within plus and minus 2^21
  half clocks, so the two bits agree, and the wrapper asserts that range. In
  the first clock of reset a credit may hold any value, so the two copies
  may grant differently and leave different values in the registers that a
  grant or a block load writes without a reset: the job, the tree job, the
  block configuration, the next job's delay and the start, total and root
  start of the tree job split. The wrapper shows that each of them is
  written again before it is read. It compares a job only while one is
  offered and an instance's block configuration once the instance has
  started a block.
* Row 65 resets the sifter's closing mask to all ones. The mask is read only
  in the closing state, which is entered only from the evaluation step that
  loads it, and the wrapper asserts that the two masks agree in that state.
  The proof sets ``COR_QUEUE_DEPTH`` to 4, which leaves the clusters and the
  mask at their shipped sizes.
* Row 67 resets the scheduler's descriptor valid flag to 1. After reset the
  faulty copy may keep an unprepared descriptor marked valid until the
  instance's first restart, which clears it. The proof takes two facts of
  the rest of the engine as given: no whole block is in an instance's ring
  before its first restart since reset, because the normalizer starts the
  ring only after that restart, and the fetcher and the tree executor report
  work of an instance only for a job granted to it since reset. Under them
  the wrapper shows that the instance is never ready before the restart,
  that its oldest-sample report is 0 in both copies, and that each
  preparation step after the restart writes the same values in both. The
  wrapper also states that equal operands give equal products for the
  descriptor's multiplications. That holds for any function, and it spares
  the solver from comparing two multipliers bit by bit. Without it the
  induction step had not finished after 15 minutes.

Run time
--------

``.ci/run`` runs ``make lint``, ``make elab``, ``make gen-check``, ``make
test``, ``make coverage``, ``make formal`` and ``make mutants`` in turn, with
8 jobs on a machine of 8 cores or more and one job per core on a smaller one.
It goes on past a failing target, prints the time of each target and of the
whole run, and ends with one line ``N passed, N failed``, in which the runs of
the test runner and of the mutation runner are added to the other targets,
each counted once. It must finish within 30 minutes on 8 cores and within 60
minutes on 2 cores (``taskset -c 0,1`` with ``JOBS=2``), with room for the
tests of full-Stokes detection (about 15 to 20% more simulation), and its
last lines say whether the run kept within the budget of its machine. To fit
2 cores, the whole run should take at most about 5,500 seconds of processor
time. CI stops a run at 120 minutes. The mutants run without coverage.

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
5 seconds of wall time and 10 to 15 seconds of processor time for
``tb_main``. Its compile cache is not used for a run that starts from a
random state, which every test with a ``dut=`` key does, and a second run of
``top_smoke`` with the cache took as long as the first, so each run compiles
again (see ``tools/sim.cfg``).

The generator of a test runs once for each seed, and the runs of that seed on
both simulators copy its files. Generators and checks run with one thread in
the numerical libraries, because the runner already fills every core.

``make mutants`` runs each fault's test on the simulator that
``tools/sim.cfg`` marks for mutants, which needs no separate build, and stops
the test at its first failing seed. A kill is a failing check script, a
failure line in the simulator's log or a missing pass line. A refused compile
counts as no build, and a crash or a time-out as an error.

Verilator compiles the model's own code at ``-O1`` instead of its default
``-Os`` (``tools/sim.cfg``). The large evaluation functions of the inlined
design, such as one of about 13,000 lines for each of the four normalizers,
compile about five times faster at ``-O1``, and the runs take about as long.

Every Verilator build compiles the simulator's runtime files as well, about 16
seconds of processor time a build. The builds of one build folder share them
through ccache where it is installed (``tools/sim.cfg``), and ``.ci/run``
installs it. A unit testbench then built in 25 seconds of processor time
against 44, and the first build of the folder, which fills the cache, in 20
seconds against 25. Each unit bench has a testbench top of its own, so it
needs a build of its own. Benches of one file list, such as ``tb_boxcar`` and
``tb_sifter``, could share one build only through a top that picks the bench
at run time, which they do not have. Tests of one bench and one file list
share its build, such as ``dedisp`` and ``dedisp_charge``. ``regs_tree_off``
builds ``tb_regs`` again, because it compiles with a define of its own.

``make coverage`` only merges the data that the runs of ``make test`` wrote,
so coverage costs no second run. ``python3 dv/coverage.py --ci-only`` merges
only the runs that CI keeps, which shows on the folder of a run of every run
whether the runs that moved out of CI took any point with them.

Release target
~~~~~~~~~~~~~~

Two keys of a test's ``test.cfg`` move runs out of ``make test`` into ``make
release-test``. ``release=`` names simulators, by section or by role, and
moves every run of the test on them. ``release_seeds=`` names seeds and moves
their runs on every simulator. A run moves if either key names it. A third
key, ``release_only=``, gives the reason why every run of a test is too long
for CI and moves them all, and only ``top_tree_refsize`` has it. A release
runs ``make release-test`` together with ``make synth`` and ``make pnr``,
outside CI, so every run that leaves CI still runs there. A test without
either key runs every run in CI, and a test named by ``--test`` runs every
run, which the mutation runner relies on. The runner fails a test whose
``release=`` or ``release_seeds=`` would leave it no simulator or no seed in
CI, and one whose
``release_seeds=`` names a seed that ``seeds=`` lacks. ``make test`` prints a
note for every test and simulator with runs in the release target and the
number of such runs at its end.

The runs that stay in CI were chosen by these rules:

* Every unit test and every check-only test keeps every seed in CI, on both
  simulators.
* Every top-level test keeps at least one run in CI, on Verilator so that it
  counts coverage, unless its Verilator runs reach no point that the other
  runs in CI miss and the other simulator runs it for clearly less processor
  time. ``top_mode_inflight``, ``top_tree_rate``, ``top_tree_warmup``,
  ``top_iso_mode``, ``top_tree_slow``, ``top_search_mix`` and
  ``top_tree_roots`` therefore run on the other simulator in CI and on
  Verilator in the release target, and so do ``top_search_sk``,
  ``top_iso_config``, ``top_dump_tokens``, ``top_dump_faults``,
  ``top_dump_span``, ``top_dump_edges``, ``top_iso_flood`` and
  ``top_tree_iso``, whose ten CI runs took 530 s of processor time on the
  other simulator (a run with four jobs beside other work) against about
  1,220 s on Verilator in the run below. The other simulator took about two thirds
  of Verilator's processor time on them (149 against 230 s and 113 against
  163 s for the first two, one after the other on a quiet machine, and 643 s
  for the seven runs of the other five against about 960 s in Verilator on an
  idle machine). ``top_search_rate_4096`` runs on the other simulator only.
* The other simulator runs ``top_smoke``, ``top_reset``, ``top_ring_fault``
  (seed 1 each) and the sixteen tests above in CI, so that it checks the
  top-level assertions there as well as those of the unit tests. Every other
  run of a top-level test on it is in the release target.
* A later seed of a top-level test runs in the release target when it
  repeats the case of a seed in CI at other values, positions or widths.
  A seed stays in CI when ``doc/design_review.rst`` names it for a finding,
  when a target of the requirements names its case, or when it alone
  reaches a line, branch or cover point. Those seeds are every channel count
  of ``top_chan_accuracy`` (the -60 dBc target at each size), M = 768 and
  4,096 of ``top_reconstruct``, both mixes of ``top_search_rate`` (findings 3
  and 4), both seeds of ``top_tree_slow`` (finding T3), seed 3 of
  ``top_tree_charge`` (finding T4), the three cases of ``top_tree_iso``, the
  dump case of ``top_search_mix`` seed 2, its seven-trial seed 8 and the
  dump reader's priority (seed 4), the pulse widths 32 to 128 of ``top_search_pulse`` (seed 11, which alone
  reaches a line of ``cor_pfb``), and seeds 3 and 5 of ``top_iso_fault``,
  each of which alone reaches a fault client of ``cg_error`` or
  ``cover_stale_row_fault``.
* A moved run must not take a line, a branch or a cover point out of CI.
  ``dv/coverage.py --ci-only`` on the folder of the run described below gave
  3,966 of 4,013 lines and 2,828 of 2,899 branches, the same list of lines
  and branches not hit and every cover point hit, as the same script did on
  all of its runs.

``top_search_pulse`` keeps seed 1 (pulses of 1 frame) and seed 11 (32 to 128
frames) in CI, and ``top_tree_pulse`` seed 1 (1 frame). Seeds 2 to 5 of the
search (2 to 16 frames) and the other tree widths run in the release target.
Only the one-trial misses of seed 1 of both tests are listed in
``dv/known_failures.txt``, so any other failure of those runs, or of seed 11,
fails CI, and their other widths are checked only in the release target. ``top_mode_inflight`` keeps
seed 1 (the mode change while the job still fetches) in CI. Seed 2 (while it
computes its last channel blocks) and seed 3 (while it drains) run in the
release target. Seed 1 alone reaches every line, branch and cover point that
the three reach, and the restart with a job in progress (review finding 13)
is checked in CI by ``dedisp`` seeds 15 and 16, ``boxcar`` seeds 5 to 8,
``normalize`` and ``top_iso_mode``, and the delay table across the bank swap
by ``dedisp`` seeds 22 and 23. Seed 2 of ``top_iso_fault`` (a record read
error) and seed 4 (a window fetch error) run in the release target:
``mem_fault`` reaches the record read error, and seed 5 and
``top_dump_faults`` the window fetch error. Seed 2 of ``top_tree_roots`` (six
root jobs a block) and of ``top_tree_charge`` (the plan sizes of seed 1 at
another C) run in the release target, although the review's rows T1 and T4
describe their cases as well.

The times below are processor seconds of the run described below, each
covering the generator, the simulation and the check. A generator runs once
for a seed and is counted in the run that ran it. Runs in the release target
were not run there, except those that moved after it, whose times are given.
``tree_exec`` seed 11 (the reference plan) took 37 s of processor time on
Verilator and 39 s on the other simulator. ``top_tree_refsize`` runs in the
release target only (``release_only=`` in its ``test.cfg``), because each of
its runs takes 474 to 787 s of processor time.

.. list-table::
   :header-rows: 1
   :widths: 26 10 36 28

   * - Test
     - Seeds
     - In CI (processor seconds)
     - Release target
   * - ``top_search_pulse``
     - 1 to 5, 11, 12
     - Verilator seeds 1 (82 s) and 11 (341 s)
     - Verilator seeds 2 to 5 (79, 80, 83, 85 s) and 12, other simulator
   * - ``top_search_mix``
     - 1 to 5, 8
     - other simulator seeds 2, 4 and 8 (83 and 88 s for seeds 2 and 8 on a
       quiet machine)
     - Verilator (seeds 1, 2 and 8 170, 169 and 172 s, seed 4 142 s and seed
       5 134 s measured apart), other simulator seeds 1, 3 and 5
   * - ``top_tree_slow``
     - 1, 2
     - other simulator (80 and 80 s on a quiet machine)
     - Verilator (155 and 210 s)
   * - ``top_tree_charge``
     - 1 to 3
     - Verilator seeds 1 and 3 (187 and 180 s)
     - Verilator seed 2, other simulator
   * - ``top_tree_iso``
     - 1 to 3
     - other simulator (66, 33 and 65 s)
     - Verilator (122, 50 and 129 s)
   * - ``top_mode_inflight``
     - 1 to 3
     - other simulator seed 1 (149 s on a quiet machine)
     - Verilator (seed 1 293 s), other simulator seeds 2 and 3
   * - ``top_tree_pulse``
     - 1 to 8
     - Verilator seed 1 (129 s)
     - Verilator seeds 2 to 8 (seed 4 163 s), other simulator
   * - ``top_iso_fault``
     - 1 to 5
     - Verilator seeds 1, 3 and 5 (79, 76 and 75 s)
     - Verilator seeds 2 and 4, other simulator
   * - ``top_tree_rate``
     - 1, 2
     - other simulator seed 1 (113 s on a quiet machine)
     - Verilator (seed 1 213 s), other simulator seed 2
   * - ``top_tree_warmup``, ``top_tree_roots``, ``top_iso_mode``
     - 1 to 3, 1 and 2, 1 and 2
     - other simulator seed 1 (117, 85 and 110 s on a quiet machine)
     - Verilator (seed 1 193, 140 and 189 s), the other seeds on the other
       simulator
   * - ``top_tree_refsize``
     - 1, 2
     - none
     - Verilator (787 and 666 s), other simulator (548 and 474 s), measured
       on a loaded machine
   * - ``top_chan_accuracy``
     - 1 to 8
     - Verilator (5 to 51 s, 169 s in all)
     - other simulator
   * - ``top_reconstruct``
     - 1, 2
     - Verilator (10 and 53 s)
     - other simulator
   * - ``top_search_rate``
     - 1, 2
     - Verilator (39 and 33 s)
     - other simulator
   * - ``top_iso_config``, ``top_search_sk``,
       ``top_dump_tokens``, ``top_dump_span``, ``top_dump_faults``,
       ``top_iso_flood``, ``top_dump_edges``
     - 1, 2
     - other simulator seed 1 (53, 66, 60, 47, 50, 47 and 43 s)
     - Verilator (seed 1 132, 117, 114, 97, 90, 89 and 88 s), other
       simulator seed 2
   * - ``top_mode_search``, ``top_search_history``,
       ``top_search_four``, ``top_search_admission``, ``top_search_pins``,
       ``top_search_queue``
     - 1, 2
     - Verilator seed 1 (53, 47, 44, 40, 40 and 34 s in this order)
     - Verilator seed 2, other simulator
   * - ``top_search_reset``
     - 1 to 4
     - Verilator seeds 1 and 3 (52 s, and 50 to 90 s on a loaded machine)
     - Verilator seeds 2 and 4, other simulator
   * - ``top_ring_reenable``
     - 1 to 4
     - Verilator seeds 1 to 3 (14, 23 and 10 s)
     - Verilator seed 4, other simulator
   * - ``top_lite_pipelined``
     - 1, 2
     - both simulators, seed 1 (Verilator 2 s, other simulator 8 to 14 s)
     - both simulators, seed 2
   * - ``top_tree_refused``, ``top_tree_leaf_shift``
     - 1
     - Verilator (68 and 54 s)
     - other simulator
   * - ``top_mode_change``, ``top_output_drops``
     - 1
     - Verilator (61 and 48 s)
     - other simulator (33 and 33 s)
   * - ``top_search_warmup``
     - 1 to 3
     - Verilator seed 1 (26 s)
     - Verilator seeds 2 and 3, other simulator (seed 1 35 s)
   * - ``top_cw_overflow``, ``top_gaps``, ``top_ring``
     - 1, 2
     - Verilator seed 1 (3, 5 and 8 s)
     - seed 2, other simulator (seed 1 11, 12 and 17 s)
   * - ``top_smoke``, ``top_reset``
     - 1, 2
     - both simulators, seed 1 (Verilator 3 and 6 s, other simulator 11 and
       13 s)
     - both simulators, seed 2
   * - ``top_ring_fault``
     - 1
     - both simulators (Verilator 7 s, other simulator 16 s)
     - none
   * - ``top_search_rate_4096``
     - 1
     - other simulator (330 s)
     - none
   * - every unit and check-only test
     - all
     - every run (Verilator 251 s, other simulator 386 s, check-only 135 s)
     - none

Measurements
~~~~~~~~~~~~

Before the release target and the faster generators, the last whole
``.ci/run`` on a clean clone with an empty ``HOME``, on an otherwise idle 8-core machine, passed in 3,221 seconds,
of which ``make test`` took 2,835 seconds. Its 320 test runs added up to
20,378 seconds, the 147 top-level runs to 19,205 seconds of that, and the
builds to 820 seconds.

The figures below were measured on the shared 8-core machine at a load
average of 15 to 26, so wall times are long and processor times are given
where they matter. Before and after were run side by side at the same load.

=================================================  ==========  ==========
Step (processor time unless wall time is named)    Before      After
=================================================  ==========  ==========
Generators of 20 top-level tests, one seed each    474 s       125 s
Generator of ``top_search_pulse``, seed 11         130 s       30.2 s
Generator of ``top_search_rate_4096``              103 s       14.8 s
Channelizer model, 6,033 frames, wall time         14.9 s      4.5 s
Stimulus of the ``top_mode_inflight`` check        98 s        24 s
Seven runs in the other simulator, wall time       681 s       569 s
Generator runs for a seed on both simulators       2           1
Verilator run of ``top_iso_config``, generator     20.2 s      4.9 s
Same run, simulation                               210.7 s     210.7 s
Same run, check                                    17.2 s      12.6 s
Verilator run of ``top_search_four``, generator    17.4 s      6.6 s
Same run, simulation                               72.2 s      72.2 s
Same run, check                                    10.5 s      5.8 s
Build of ``tb_main`` with coverage, wall time      238 s       238 s
=================================================  ==========  ==========

The 20 generators ran seed 1, seed 11 for ``top_search_pulse``, and include
the two named below them. The channelizer model ran at a load of about 20 and the stimulus of the
``top_mode_inflight`` check (seed 3) at a load of about 18. The build of
``tb_main`` ran on 4 threads at ``-O1`` and is unchanged. The runs of
``top_iso_config`` and ``top_search_four`` (seed 1, coverage on) simulated
once each, and both checks read the output, so the simulation time is the
same in both columns. Generator, simulation and check together came to 248
against 228 seconds (8% less) and to 100 against 85 seconds (15% less). The seven runs
were ``top_mode_change`` seed 1 (108 against 78 seconds),
``top_search_queue`` seeds 1 and 2 (76 and 114 against 64 and 75),
``top_iso_config`` seeds 1 and 2 (167 and 170 against 177 and 133) and
``top_smoke`` seeds 1 and 2 (22 and 24 against 23 and 20), each with the
runner of its tree at one job, both trees at once. They ran on one simulator,
so they show the faster generators and checks but not the shared generator.

A Verilator run of ``top_search_queue`` (seed 1, coverage on, 46 seconds of
processor time) was sampled with ``perf``. The evaluation functions of the
design took about 85% of the time, Verilator's assertion enable checks 5% and
the wide-word inserts of the FFT and the normalizers 4.5%. No code of the
testbench (memory model, stream sinks, ADC source, port checks) showed on its
own, so the testbench was left as it is. Coverage counting adds 37% to a
Verilator run. The same run took 60.3 seconds of processor time with
coverage and 44.1 seconds without it, side by side. Coverage stays on in
every Verilator run, because ``make coverage`` counts them all.

Verilator's compile options were measured on ``tb_main``. Without coverage
the build took 428 seconds of processor time. At ``OPT_FAST=-O2`` with
coverage, the two largest evaluation files alone had taken 7.8 minutes of
processor time each without finishing when the build was stopped, so a build
at ``-O2`` costs well over twice the ``-O1`` build, which sits at the start
of every ``make test``, and its run speed was not measured. ``-O1`` stays.
Threads in the model (``--threads``) spread one run over more cores without
cutting its processor time, and the runner already keeps every core busy, so
they are not used. ``-fno-inline`` halved the compile at ``-Os`` but made the
runs of ``top_smoke`` and ``top_search_queue`` 53% and 27% longer, so it is
not used either. ``--x-assign`` and ``--x-initial`` stay at ``unique``,
because they give the random start state that the tests rely on, and the
design assigns no unknown value that they could slow down.

The fixed waits of the top-level scripts were read in the generators. They
hold a ring wrap, a dump sink or a candidate watch whose latencies the checks
measure, or let the engine finish its last blocks after the stream. None of
them waits on nothing, so none was shortened.

The generators and checks of the top-level tests spent most of their time in
the channelizer model, frame by frame, in the integer normalizer model,
channel by channel, and in writing the beat file, line by line. These now
work on whole arrays (``dv/model``, ``dv/tb/cor_tb_io.py``). Every file
written by the generators of all 31 top-level tests (one seed each) and
every model frame of a set of streams with gaps, one-polarization beats and
mode changes stayed the same, bit for bit. The check of
``top_mode_inflight`` reads the played beat file back instead of drawing the
stream's 4,096 tones again.

Last run before the moves
~~~~~~~~~~~~~~~~~~~~~~~~~

``.ci/run`` ran on a clean clone of release 1.1 (``a9f61b5``), before the
moves and the compile cache above, with 8 jobs on the shared 8-core machine
at a load average of 20 to 38 from other work. It passed in 3,146 s, of
which ``make test`` took 2,498 s, ``make formal`` 167 s and ``make mutants``
426 s. Its wall times therefore say little, and the runner's processor times
are used. ``make test`` passed 298 runs with 4 known failures.
``python3 dv/run_times.py`` on its log summed:

================================================  =================
Part (processor seconds)                          ``make test``
================================================  =================
20 Verilator builds                               1,351 s
of which ``tb_main`` (4 threads)                  333 s
Top-level runs in Verilator                       5,474 s
Top-level runs in the other simulator             511 s
Unit runs in Verilator                            251 s
Unit runs in the other simulator                  386 s
Check-only runs                                   135 s
Builds and runs                                   8,108 s
================================================  =================

The runs that moved to the release target after it took 2,535 s (2,394 s in
Verilator, 141 s in the other simulator). The other simulator's runs that
replace nine of them in CI took 905 s on a quiet machine, about 1,160 s at
the load of that run, so the runs in CI now take about 5,380 s at that load.
The compile cache saves about 15 s on each of the 20 builds but the first few,
which start together before the cache holds anything, so the builds come to
about 1,080 s and ``make test`` to about 6,460 s at that load. The load
raised the processor time of a run as well. Seed 1 of ``top_mode_inflight``
and ``top_tree_rate`` took 293 and 213 s in Verilator in that run and 230
and 163 s on the quiet machine after it, 22% less, so on an idle machine
``make test`` should take about 5,040 s.

Measured times
~~~~~~~~~~~~~~

The whole runs were made on a clean clone with an empty ``HOME``. You
measure 8 cores with ``bash .ci/run`` on a machine of 8 cores, and 2 cores
with ``taskset -c 0,1 env JOBS=2 bash .ci/run``, which keeps every job on two
cores. ``python3 dv/run_times.py build/ci.log --jobs 8 --jobs 2`` sums the
test runner's part of the log, per test and simulator. The 8-core run was
made on 8061fdc on an otherwise idle machine. The 2-core run was made on
7b68acf, whose tests differ from 8061fdc only in the cycle watchdog of the
three full-Stokes unit benches, while ``make release-test`` ran on the other
six cores, and its processor time was taken with ``/usr/bin/time``.

========================================  ==========================================
Measurement                               Result
========================================  ==========================================
``.ci/run`` on 8 cores, released tests    1,814 s (30.2 minutes), 408 passed, 0 failed
``make test`` on 8 cores, released tests  1,273 s, 9,017 s of processor time
``make mutants`` and ``make formal`` on   359 s and 124 s
8 cores, released tests
``.ci/run`` on 8 cores                    854 s (14.2 minutes), 396 passed, 0 failed
``make test`` on 8 cores                  588 s, 4,147 s of processor time (625 s
                                          of builds, 3,515 s of runs)
``make mutants``, ``make formal`` and     180 s, 49 s and 32 s
``make lint`` on 8 cores
``.ci/run`` on 2 cores (``JOBS=2``)       2,604 s (43.4 minutes), 396 passed,
                                          0 failed, 4,883 s of processor time
``make test`` on 2 cores                  2,145 s, 4,061 s of processor time
``make mutants``, ``make formal`` and     337 s, 76 s and 38 s
``make lint`` on 2 cores
``.ci/run`` on 8 cores before the moves   2,046 s on an idle machine, 12,691 s of
                                          processor time
========================================  ==========================================

The released tests were run on 8 cores only, on a machine idle but for a
unit synthesis of a few minutes at the start of ``make test``, and took
twice the processor time of the 8061fdc run. A single run of
``top_dump_tokens`` takes 65 s on 8df1849 and 69 s on the released tests, so
the difference lies in the machine under eight jobs. The 2-core run was not
repeated (see the known issues).

A test can run on some simulators only, through the key ``sims=`` of its
``test.cfg`` (for example ``sims=verilator``), which the runner announces at
the start of each run. The key takes a simulator's section name in
``tools/sim.cfg`` or one of its roles, such as ``product`` for the other
simulator. Only ``top_search_rate_4096`` uses it.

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
                         negative is granted before any other is granted
                         twice, and no instance is granted while a late
                         payment it owes is not yet in its credit
``formal_window.write``  no write burst leaves its owner's window or a 4 KB
                         page
``formal_window.read``   no read burst leaves its owner's window or a 4 KB page
``formal_pins.seq``      the writer's current and reserved segments are never
                         pinned
``formal_pins.walk``     pins stay within the quota of their span
``formal_queue``         candidate queues lose, duplicate and reorder nothing
``formal_stokes``        no Stokes merge buffer overflows under the rate rule
                         with any cuts (bounded, depth 16)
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
code ``COMMIT_FETCH`` and must stay 0. The points of the tree mode name in
parentheses the tests and seeds that reached them in the runs described under
Coverage.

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
   * - A commit request taken by admission while another waits behind it,
       and a request queued in the clock that the head is taken
     - ``cover_admit_pop_behind``, ``cover_admit_push_at_pop``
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
       ``cg_error.cp_client.dump``, ``cg_error.cp_client.tree_read``,
       ``cg_error.cp_client.tree_write`` (both tree clients by ``mem_fault``)
   * - A reset in mid-traffic and an access in the first clock after it
     - ``cover_reset_mid_traffic``, ``cover_access_after_reset``
   * - Every plan fault rule of a tree instance, counted when the executor
       reports it
     - ``cg_plan.cp_rule.leaf_channel``, ``cg_plan.cp_rule.leaf_shift``,
       ``cg_plan.cp_rule.row_shift``, ``cg_plan.cp_rule.ring``,
       ``cg_plan.cp_rule.root``, ``cg_plan.cp_rule.time_limit`` (rules 1 to
       6 in this order, rules 1 to 5 by ``tree_exec`` seed 3, rule 1 also by
       ``tree_smoke``, rule 2 also by ``top_tree_leaf_shift``, rule 3 also by
       ``top_tree_iso`` seed 2, rule 6 by ``tree_smoke``, ``tree_exec`` seeds
       4 and 10, ``dedisp_tree`` seed 4 and ``top_tree_slow`` seed 1)
   * - A tree job stopped at four times its charge, where the charge is above
       K_block
     - ``cover_tree_limit_charge`` (``tree_exec`` seeds 4 and 10,
       ``dedisp_tree`` seed 4, ``top_tree_slow`` seed 1)
   * - A tree job that ends normally at its 64th root entry, before its
       256th entry and the block's last entry
     - ``cover_tree_job_64_roots`` (``tree_exec`` seed 8, ``dedisp_tree``
       seeds 1 and 5, ``dedisp_tree_late``, ``top_tree_charge``,
       ``top_tree_pulse``, ``top_tree_rate``, ``top_tree_roots``)
   * - A late payment of a tree job charged to a running instance
     - ``cover_tree_late_payment`` (``dedisp_tree_late``, ``top_tree_slow``
       seed 2)
   * - An entry's source read held by the table of unanswered row writes
     - ``cover_tree_read_held`` (``tree_smoke``, ``tree_exec`` seeds 1 to 6,
       9 and 10, ``dedisp_tree`` seed 4, ``top_tree_slow``,
       ``top_tree_leaf_shift``, ``top_tree_iso`` seed 3)
   * - A leaf source B whose samples reach before the stream's first sample
     - ``cover_tree_leaf_before_start`` (every Verilator run of the tree
       tests)
   * - A halved tree sum that clamps
     - ``cover_tree_halved_sat`` (no test can reach it, as the proof
       ``formal_halve`` shows, see ``dv/coverage_unreached.txt``)
