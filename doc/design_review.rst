Coriander-FRB design review
===========================

The plan was reviewed twice by reviewers who had no part in it and who worked
concrete cases through it. Every fault they could show is listed below with
its fix and the test that covers it. The first seven rows come from the first
review and the last six from the second, so row 7 + n is case n of the second
review. A fix that the design meets only in part is listed in the known
issues.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Status and test
   * - 1
     - A mode change from 4,096 to 768 channels took the hop that ended at the
       boundary as the last old frame. That frame was read for 1,024 clocks
       while new 192-clock hops were written into the banks it read, so an
       unflagged frame was corrupted, and because the frame was queued behind
       the FFT drain, the filter lagged the ingest from then on.
     - high
     - The last old frame is the one that ends at the boundary, the hop just
       filled is used by no frame, frames start only at hop boundaries and
       late windows are skipped, and the first new frame starts at the first
       boundary at or after hop 3 at which the FFT has drained. Exactly 12
       frames are invalid. An assertion checks that no history bank is read
       and written in one clock.
     - ``top_mode_change``, ``pfb``
   * - 2
     - An output FIFO of one frame (1,024 beats) admitted a frame at M = 4,096
       only when empty, while the previous frame's last beat was still in it,
       so every second frame was dropped with ``tready`` high.
     - high
     - The FIFO holds 2,048 beats, two of the largest frames.
     - ``top_output_drops``, ``requant``
   * - 3
     - An admitted instance overran its ring. A one-job instance behind three
       long jobs, with the largest SK window delaying readiness, finished 12.25
       block periods late against 12 blocks of slack. A credit cap of the
       instance's own job size threw away credit earned during a long foreign
       job, and debt had no floor.
     - high
     - The ring holds 16,384 samples per channel, every credit is held within
       plus and minus the largest job, and the fallback grant goes to the ready
       instance with the highest credit.
     - ``top_search_rate``, the model's scheduler simulation
       (``dv/model/tests/test_search_sched.py``), which runs the three mixes
       of this case, the random admitted-mix test ``sched_mix``, ``dedisp``
       (bounded-wait and credit assertions on instance mixes) and
       ``formal_wait``, an unbounded proof of the bounded wait on the
       scheduler.
   * - 4
     - Window fetch outran the read bandwidth for small or coarse DM grids. 14
       trials reaching a 4,095-sample delay needed 1.2 beats per clock, and a
       one-job instance with 16 channels loaded its only window after the
       grant and took 115% of its block period.
     - high
     - The DM step is at most 8 samples, a block's trials are split into jobs
       of nearly equal size, channel blocks are 32 channels fetched in 8-beat
       bursts, and the next job is chosen one channel block early so that its
       first window loads during the current job.
     - Fixed. The fetcher keeps 14 reads in flight. ``top_search_rate`` runs
       the review's N_DM = 14 case at 98% of the load limit and N_DM = 1 at
       C = 16, and ``dedisp`` seeds 4 and 13 check the fetch-heavy case
       (N_DM = 1, a delay of 4,095, C = 16) within the 1,292.5 engine clocks
       per block charged by admission. ``dedisp`` seed 19 takes 8,604.5
       engine clocks for a fetch-bound block of 128 channels against 10,340
       charged. ``dedisp_charge`` checks every job run against its charge,
       which includes the load of each job's first window behind a short job
       before it, and finds every run within 0.97 of it.
   * - 5
     - The pin walk read segment P's sequence number, the writer chose P as its
       next segment in the following clock from a bitmap where P was still
       unpinned, and the walk then pinned P. The writer filled a pinned
       segment and the dump sent new data under the old slot's header.
     - high
     - The writer reserves its next segment one slot ahead, the reservation and
       every pin pass through one read-modify-write sequencer, and a reserved
       or current segment counts as overwritten for pinning.
     - ``ring_trig`` triggers on the slot that the next reservation takes at
       each clock offset from 40 before to 4 after the segment end, sees both
       outcomes and checks every dumped byte. The sequencer and the writer
       assert that no pin lands on the current or reserved segment and that
       no pinned segment is written. At the top level ``top_dump_edges``
       reaches the writer's next segment at three segment phases and checks
       the first pinned slot against the writer's position and every dumped
       byte. ``formal_pins`` proves on the sequencer that the writer's current
       and reserved segments are never pinned, and ``ring_mem`` stops the
       ring at each clock from 0 to 12 after a segment move.
   * - 6
     - With 16 segments and quotas 7, 0 and 7, instance C pinned 7, then C's
       quota was cut to 0 and B's raised to 7, both accepted. A pinned 7 and B
       the rest, and the writer had no unpinned segment.
     - medium
     - In the quota sum each instance counts the larger of its quota and the
       segments it holds pinned now.
     - ``regs`` refuses the second commit with the pinned counts driven by
       the test, and ``top_search_pins`` and ``top_dump_span`` refuse it at
       the top level while real spans are pinned and accept it once they have
       been dumped.
   * - 7
     - At M = 256 a count jump at the 10th beat of a hop put samples from both
       sides into 16 frames, and only 15 were flagged.
     - medium
     - Every frame whose window holds samples from both sides of a gap carries
       the gap flag, 16 frames, or 15 when the gap falls on a hop boundary.
     - ``top_gaps``, ``pfb``
   * - 8
     - Credit saved by an instance with no ready job let it take several jobs in
       a row once its blocks became ready, while a fast instance waited beyond
       its ring slack.
     - high
     - The scheduler uses deficit round-robin. An instance with no ready job
       holds its credit at or below zero, and credits stay within plus and
       minus the largest job. At each decision the last granted instance is
       placed last in the round-robin order, and the grant goes to the first
       ready instance whose credit is not negative, or else to the ready
       instance with the highest credit. The last granted instance takes
       another job at once only when no other ready instance has a credit that
       is not negative.
     - Fixed in the engine's scheduler. ``dedisp`` checks the bounded-wait
       assertion (seed 10). The random admitted-mix test ``sched_mix`` runs
       4,000 admitted mixes in the scheduler model and finds the longest wait
       at 18.5 block periods against at least 43 of ring slack.
       ``formal_wait`` proves the bounded wait without a depth bound.
   * - 9
     - Admission counted only compute, so an instance whose window fetch took
       longer than its compute was admitted and overloaded the engine.
     - high
     - The load charges each 32-channel block the larger of its compute clocks
       and a bound on its fetch clocks, so a fetch-bound configuration that
       does not fit is refused with ``COMMIT_LOAD``.
     - ``regs`` (loads and refusals against the test's own formula) and
       ``top_search_admission``. The engine meets the charge in the
       fetch-heavy and fetch-bound blocks of row 4 and in every job run of
       ``dedisp_charge``.
   * - 10
     - Windows were checked only against their own bounds, so two instance
       windows, or an instance window and the ring window, could overlap, and
       a mode commit to a larger M could leave a running instance's window too
       small for its ring.
     - high
     - An instance commit, a ring enable and a mode commit are refused when a
       window would overlap another or be too small at the new M
       (``COMMIT_WINDOW_OVERLAP``, ``COMMIT_WINDOW_SIZE``).
     - ``regs``, ``regs_window_hold``, ``top_search_admission``. The checks
       compare against the windows and N_f both in force and held for a
       restart, and while a mode change is pending an instance commit is
       checked at both M. The assertions ``a_windows_apart``,
       ``a_ring_apart`` and ``a_nf_divides`` state the invariant.
   * - 11
     - After a fetch stall of an odd number of clocks the accumulator resumed
       with its row parity flipped, so a read and a write-back met in one
       single-port half.
     - high
     - Row parity follows a free-running clock phase, so accumulation always
       resumes after an even number of stall clocks. An assertion checks that
       no half is read and written in one clock.
     - Fixed in the engine. ``dedisp`` runs the engine's assertion that no
       accumulator half is read and written in one clock.
   * - 12
     - The dump header gave no frame offset or byte count, so a receiver could
       not find the first frame of a segment that starts with the tail of a
       frame, nor the end of a segment closed early.
     - medium
     - first_frame is the first frame that starts in the segment, and
       frame_offset and valid_bytes come from the segment table into the
       header. A segment closed early sends only its valid bytes.
     - ``top_dump_edges`` checks the header and data of a segment closed
       early by a mode change and of M = 768 segments that start inside a
       frame against the model, and ``top_dump_span`` those of a span that
       wraps the ring end.
   * - 13
     - A job in progress at an instance restart kept reading the ring that the
       restarted stream was writing, and its peaks, triggers and record
       write-backs came from the old stream.
     - high
     - At every restart the results of the job in progress are discarded, and
       the restarted stream writes its ring only after that job's reads have
       completed.
     - Fixed. Issued reads complete and the job issues no more, queued jobs
       that have not started to drain are discarded, and the ring writer
       waits for the reads. Rows of a job whose drain had started are marked
       stale and make no peak, candidate or record write-back. ``dedisp``
       seeds 15 and 16 and ``boxcar`` seeds 5 to 8. ``normalize`` checks that
       no ring write is issued while the engine reports reads of the old
       stream, and ``top_iso_mode`` that no fetch of the old mode follows a
       mode change's restart. No top-level test checks that the ring is not
       written before those reads end.

Tree dedispersion mode
----------------------

The tree dedispersion mode was reviewed in the same way before any of its RTL
was written. The fixes below are in the specification (Tree dedispersion in
the interface). Each row names the tests that cover it at the engine and at
the top level.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Status and test
   * - T1
     - At C = 1,024 and N_DM = 2,048 (R = 21,493), a job of 256 consecutive
       entries held 256 root entries, while an accumulator bank holds 64
       trials and drains only after its job ends. Later trials overwrote
       earlier ones or stalled the engine for every instance.
     - high
     - A tree job ends at its 256th entry or at its 64th root entry,
       whichever comes first.
     - Built in the scheduler. ``dedisp_tree`` seed 1 splits blocks of 150
       trials at C = 32 into jobs of 256 entries, of 24 roots and of 64 roots,
       and drains every trial's row once against the model.
       ``top_tree_roots`` passes at the top level with C = 64 and N_DM = 256
       in four root jobs and C = 32 and N_DM = 320 in six: every trial's
       record is written once per block and equals the model's record of
       that trial. ``top_tree_refsize`` runs the reference size, C = 1,024
       and N_DM = 2,048 (R = 19,462 from the current builder, 32 root jobs
       of 64 roots a block), for four blocks, and checks the same for every
       one of the 2,048 trials. ``tree_exec`` seed 11 checks every root row
       of the reference plan at that size against the model for three blocks.
   * - T2
     - After a start, rows of the largest trials reach back before the stream
       and hold partial sums for several blocks. Statistics seeded from them
       underestimated sigma by 1.5 to 2.3 times, so noise made false
       candidates, and a peak early in block 2 reported a negative time.
     - high
     - Trial d stays in warm-up for the warm-up count plus ceil(sweep_d /
       256) blocks, makes no peak and seeds its statistics in each of them.
     - Built. ``top_tree_warmup`` searches noise after a start, a commit
       restart and a mode commit with a threshold at which noise makes
       candidates, finds none in any trial's warm-up and every candidate
       equal to the model, and finds a pulse in the largest trial's first
       searched block at the model's time, which is not negative.
   * - T3
     - At M = 256 a legal plan that chains every entry on the row the
       previous entry wrote takes about 220 clocks per entry against the 24
       charged. Its instance keeps a positive credit and a direct instance
       beside it gets one job per 56,000 clocks and overruns its ring.
     - high
     - A tree job pays its nominal charge at the grant and every clock beyond
       it at its end, and a job that runs for four times its nominal charge
       is stopped and faults its instance with the plan cause.
     - Built in the scheduler and the executor, with the limit at four times
       the larger of N and K_block. ``dedisp_tree`` seed 1 checks every
       nominal charge and late payment against the credit, and seed 4 the
       stop at exactly 4 max(N, K_block) clocks from its start beside a direct
       instance that loses nothing. ``top_tree_slow`` runs that pair at the
       top level: in seed 1 the tree instance faults alone with rule 6 at its
       first job, in seed 2 it keeps up while paying late, and the direct
       instance loses nothing in both.
   * - T4
     - Each root reads and writes a 5-beat record, and two outstanding record
       reads give about one record per 52 clocks at 100 clocks of latency.
       Rows need about 4.5 writes outstanding. A tree instance at C = 64 and
       N_DM = 1,024 then used about 90% of the engine against 78% admitted.
     - medium
     - Roots are charged K_root = 56 clocks, and the caps of the engine's
       write client and the record prefetch let rows and roots keep their
       charged pace at 100 clocks of latency without touching the ring
       writer's share.
     - Fixed. ``top_tree_charge`` times every tree job at the memory port at
       100 clocks of latency with four filterbank writers and dumps running,
       on reference plans at C = 16, 32, 64 and 128 with N_DM = 128 and 256,
       and C = 64 with N_DM = 1,024 at 99.4% of the load limit beside direct
       instances with no drop or overrun. Every block stays within its
       nominal charge, at 0.50 to 0.79 of it.
   * - T5
     - A plan naming a row past the end of the window had its burst refused,
       no write response came, and the row stayed in the table of
       unacknowledged writes. After a restart with a larger window, a read of
       that row waited forever and every instance overran.
     - medium
     - The memory manager answers a refused burst to its client as refused,
       and the executor drops an instance's table entries at its fault, stop
       or restart.
     - Fixed. ``tree_exec`` seed 4 refuses a row write outside the window and
       then runs a restarted job that reads that row. ``top_tree_refused``
       faults a tree instance with ``FAULT_WINDOW`` on a plan whose last rows
       lie past its window, sees no burst in that window after the fault,
       restarts it with the whole window, and checks every row beat and
       candidate of the restarted stream against the model while the other
       instances lose nothing.
   * - T6
     - Leaf reads reach back before the block by the largest leaf shift, which
       the oldest-sample report did not include.
     - low
     - The engine reports 256 b - 768 as the oldest sample of a tree block,
       leaf samples before the stream's start read as 0, and a leaf shift
       above 768 is a plan fault.
     - Fixed. ``dedisp_tree`` checks that the oldest sample of a tree
       instance never passes 256 b - 768 of the job it runs.
       ``top_tree_leaf_shift`` runs a plan with a leaf shift of 768 against
       the model from block 0, where leaf samples before the start read as 0,
       and faults a plan with a shift of 769 with rule 2 at its entry.
