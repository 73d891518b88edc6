Coriander-FRB formal proofs
===========================

Six properties of the block, and the tree adder's rule that a halved sum
never clamps, are proved with SymbiYosys on the units that own them. Each
proof wraps its unit in a module under ``dv/formal/<proof>/``,
leaves every unit input free except for the assumptions listed below, and
checks the property with immediate assertions over helper state in the
wrapper. Yosys reads SystemVerilog through ``read_slang``, which accepts only
immediate assertions and clocked single-expression properties in a proof, so
the same properties are written a second time as concurrent assertions at the
end of the units, where they run in every unit and top-level test.

``read_slang`` defines ``SYNTHESIS`` unless told otherwise, and every unit
keeps its concurrent assertions inside ``ifndef SYNTHESIS``. The proofs
therefore read the units exactly as synthesis does, and the simulators, which
do not define ``SYNTHESIS``, keep every assertion.

A wrapper starts in reset and may reset the unit again at any clock. Its
helper registers have initial values, which only the proof uses, to mark the
first clock. Where a wrapper needs a unit's internal state, for a definition
the ports do not show or for an induction lemma, it names the signal through
the hierarchy. Every lemma is itself asserted, so a wrong lemma fails the
proof instead of weakening it.

Running the proofs
------------------

``make formal`` runs every proof with ``dv/formal/run.py``, ``JOBS`` at a
time, and writes the work folders and logs to ``build/formal``. It prints one
line per proof with its name, engine, result, depth and run time, and ends
with ``N passed, N failed``. Only a proof that SymbiYosys reports as PASS with
exit code 0 passes. A failure, an undecided induction (UNKNOWN), an error or
a time-out (300 s by default) fails the target.

======================  ================================================
Option of ``run.py``    Meaning
======================  ================================================
``--proof NAME``        run only this proof (repeatable), also one that
                        ``make formal`` leaves out
``-j N``                proofs run in parallel
``--timeout S``         seconds before a proof is stopped and failed
``--list``              list the proofs, run nothing
======================  ================================================

Proofs
------

The sizes are set with the build-size macros of ``rtl/cor_pkg.sv``. Every
other size is the shipped one.

.. list-table::
   :header-rows: 1
   :widths: 17 30 17 16 20

   * - Proof
     - Wrapper and unit
     - Size
     - Engine
     - Result
   * - ``formal_frames``
     - ``cor_formal_frames``, ``cor_ingest``
     - shipped (M up to 4,096)
     - smtbmc bitwuzla
     - unbounded, k-induction at depth 4
   * - ``formal_frames.hist``
     - ``cor_formal_hist``, ``cor_pfb`` with its history, coefficient and
       multiply units reduced to their ports
     - shipped (M up to 4,096)
     - smtbmc bitwuzla
     - unbounded, k-induction at depth 6
   * - ``formal_wait``
     - ``cor_formal_wait``, ``cor_dedisp_sched`` with its descriptor and
       tree job modules
     - shipped (4 instances)
     - abc pdr
     - unbounded
   * - ``formal_wait.limit``
     - ``cor_formal_limit``, ``cor_dedisp_tree_plan``
     - shipped
     - smtbmc bitwuzla
     - unbounded, k-induction at depth 4
   * - ``formal_halve``
     - ``cor_formal_halve``, ``cor_dedisp_tree_add`` with its source buffers
       reduced to their ports
     - shipped (32 samples a word)
     - smtbmc bitwuzla
     - unbounded, k-induction at depth 12
   * - ``formal_window.write``
     - ``cor_formal_window``, ``cor_mem_port`` as the write port
     - shipped (7 clients, tree row write included)
     - smtbmc bitwuzla
     - unbounded, k-induction at depth 6
   * - ``formal_window.read``
     - ``cor_formal_window``, ``cor_mem_port`` as the read port
     - shipped (4 clients, tree read included)
     - smtbmc bitwuzla
     - unbounded, k-induction at depth 6
   * - ``formal_pins.seq``
     - ``cor_formal_pins_seq``, ``cor_ring_seq``
     - 8 segments
     - abc pdr
     - unbounded
   * - ``formal_pins.walk``
     - ``cor_formal_pins_walk``, ``cor_ring_walk``
     - 8 segments
     - abc pdr
     - unbounded
   * - ``formal_queue``
     - ``cor_formal_queue``, ``cor_sifter_queue``
     - 64 entries, RAM path
     - smtbmc bitwuzla
     - unbounded, k-induction at depth 4
   * - ``formal_tree``
     - ``cor_formal_tree``, ``cor_dedisp_tree_issue`` and
       ``cor_dedisp_tree_write``
     - write table of 4 entries (16 shipped), 4 instances
     - smtbmc bitwuzla
     - unbounded, k-induction at depth 4
   * - ``formal_tree.shipped``
     - as ``formal_tree``
     - write table of 16 entries, 4 instances
     - smtbmc bitwuzla
     - unbounded, k-induction at depth 4
   * - ``formal_stokes``
     - ``cor_formal_stokes``, ``cor_stokes_merge``
     - shipped (4 instances, 4-beat buffers)
     - smtbmc bitwuzla
     - bounded, depth 16

Every proof but ``formal_wait`` and ``formal_frames.hist`` also has a cover
task, run by ``make formal`` as ``formal_frames.cover``,
``formal_wait.limit_cover``, ``formal_halve.cover``, ``formal_window.cover``,
``formal_window.read_cover``, ``formal_pins.seq_cover``,
``formal_pins.walk_cover``, ``formal_queue.cover`` and ``formal_tree.cover``.
A cover task passes only when a bounded search reaches every cover statement
at the end of its wrapper, which shows that the cases the checks are written
for can happen under the wrapper's assumptions. The covers reach a tagged
sample in the second row of a mode, a gap inside a row and at a row start, a
switch after a full row, a tree job that ends with its last sums, one that
started after the direct job before it and one stopped by its time limit, a
tagged request passed and
refused on each port, a tree row write and a tree read passed and refused,
the tree row write at its cap of 6, two tagged queue entries popped in
order, a push and a pop in one clock, a pin set while the writer holds a
reservation, a refused reservation, a walk at its quota, a cut walk, a source
read held behind an unanswered row write, a row write answered, one refused,
and one dropped after a kill, a halved tree word at each end of the
16-bit range and a plain tree sum that clamps. A bounded search for ``formal_wait`` did not
reach a grant to a third instance while the first still waited within 300 s,
so that proof has no cover task. Its late payment is reached from reset by
the traces of 26 to 28 clocks that the planted faults below produced, but a
bounded search with smtbmc reached only 21 clocks in 900 s, too short for a
cover task. The limit cover
reaches a stop through a job that waited long after its grant, because a job
taken at once runs 4 K_block = 16,384 clocks or more before its limit.

``formal_tree.shipped`` runs the tree proof at the shipped 16 table entries.
It takes about two minutes, too long for ``make formal``, so it runs only when
you name it (``python3 dv/formal/run.py --proof formal_tree.shipped``).

All twenty tasks pass. ``make formal JOBS=2`` took 202 s of wall time and
about 370 s of processor time on a machine shared with other jobs.
``formal_wait`` takes 164 s of it (108 s to 164 s over three runs), the
frames cover 65 s, the history task 19 s, and every other task between 2 s
and 28 s. ``formal_tree.shipped`` took 120 s when run by name. The two
tasks of ``formal_halve`` were added after that run, and run alone on the
shared machine they passed in 20 s and 24 s.

Each proof was also run once against a copy of the design with a planted
fault, to show that its checks can fail: the ingest's lanes swapped in one
word, the round robin starting at the last granted instance, a window end
check 64 bytes too wide, the sequencer's reservation check removed, the
walk's quota compare relaxed to at most, the queue FIFO reading its tail,
and the tree adder rounding a halved sum with 3 in place of 1.
Each fault failed its proof, with a counterexample of 3 to 16 clocks.

The checks added for the tree mode were tried in the same way. The faults in
the table below are deliberate test bugs, each applied to a copy of the RTL
and never to the design. Each was searched from reset with a bounded model
check of the proof's wrapper (SymbiYosys in bmc mode, smtbmc for the tree,
limit and window wrappers, abc bmc3 or the proof's own abc pdr for the
scheduler), and the table gives the check that failed and the length of the
trace.

.. list-table::
   :header-rows: 1
   :widths: 18 50 32

   * - Proof
     - Planted fault
     - Result
   * - ``formal_tree``
     - the issue unit ignores the second slot of a source B read that
       straddles two blocks
     - ``c_no_read_unanswered``, 10 clocks
   * - ``formal_tree``
     - the write unit keeps the table entry of a refused write
     - ``c_refuse_leaves`` within 16 clocks (the lemma ``c_one_place`` first)
   * - ``formal_tree``
     - a kill leaves the instance's table entries valid
     - ``c_kill_drops``, 8 clocks
   * - ``formal_tree``
     - the write unit hands on the request of a row that a kill cancelled
     - ``c_no_write_after_kill`` within 14 clocks
   * - ``formal_tree``
     - write-busy is taken from the valid entries instead of the busy ones
     - ``c_write_busy`` within 14 clocks
   * - ``formal_wait``
     - a tree job pays late also when it took exactly its charge
     - ``c_late_own``, 26 clocks
   * - ``formal_wait``
     - the late payment is not doubled into half clocks
     - ``c_late_amount``, 27 clocks
   * - ``formal_wait``
     - every tree entry is charged K_root
     - ``c_late_bound``, 28 clocks
   * - ``formal_wait``
     - an instance is granted in the clock of its own late payment
     - ``c_grant_paid``, 30 clocks
   * - ``formal_wait``
     - the round robin starts at the last granted instance
     - ``c_bounded_wait``, 23 clocks
   * - ``formal_wait``
     - the lower credit clamp lets one half clock more through
     - ``c_credit_range``, 24 clocks
   * - ``formal_wait.limit``
     - the limit compare fires one clock late
     - ``c_within_limit`` within 12 clocks
   * - ``formal_wait.limit``
     - a job stopped by the limit reports no plan fault
     - ``c_limit_fault`` within 12 clocks
   * - ``formal_wait.limit``
     - a job's end reports one clock less than it ran
     - ``c_end_report`` within 12 clocks
   * - ``formal_wait.limit``
     - the unit is ready for a job while one is active
     - ``c_one_job`` within 12 clocks
   * - ``formal_window``
     - a client is granted while it holds its cap
     - ``c_client_cap`` within 12 clocks, clients 1 to 5

Two tries found nothing, for stated reasons. A late payment charged to the
last granted instance instead of the ended job's instance passed
``formal_wait``, because under the executor's contract no job is granted
while a tree job runs, so the two are always the same instance. The upper
credit clamp set one half clock higher was not failed by ``abc pdr`` within
900 s, because a credit reaches the clamp only after hundreds of thousands of
clocks of earning. ``c_wait_grants`` cannot fail alone: with four instances,
a fourth grant to others during one wait repeats an instance, which fails
``c_bounded_wait`` first.

Samples and frames (``formal_frames``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The solver tags one sample of one accepted beat. The wrapper numbers the
beats of each mode from its first sample, M/4 beats to a hop row, and checks
that the tagged sample leaves in the word and lane its position in the row
implies (sample 3b + k of the row goes to word (3b + k)/4, lane
(3b + k) mod 4), in the row its count implies, once, with its own X and Y
data. It also checks that the words of a row leave in order from 0, that
each mode starts on word 0 of a row, and that the word marked as a row's
last leaves exactly one clock after the row's last beat is taken, so rows
leave at least M/4 clocks apart. A mode switch acknowledged by the ingest
must fall after the last beat of a row, or before the mode's first sample. A
gap beat inside a row must set the gap flag of the word that holds its first
sample, and a gap beat that starts a row must set the row gap flag, so the
filter can flag exactly the frames whose window spans the break.

Assumptions: the filter holds a switch request and its mode until the
acknowledge, as ``cor_pfb`` does. The ADC ports are free, including counts,
one-sided beats and gaps.

History addressing (``formal_frames.hist``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The second task takes the hop rows from the ingest port of ``cor_pfb`` and
checks where the filter reads them. The history, coefficient and multiply
units are replaced by modules with the same ports and no logic, because the
property concerns addresses only. The wrapper counts the rows of each mode
and the bank each row fills, with its own counters, and derives from them
when frames must start and what they must read.

* Frames start only at row ends. Without a mode change, frame m starts at
  the end of row m + 15, from row 15 on. After a switch, the row that ends
  with the switch starts no frame, and the first new frame starts at the
  first row end at or after row 3 that finds the filter's output pipeline
  and the FFT drained (the filter's own ``drained``). Every row end after it
  starts a frame until the next switch.
* A frame reads for M/4 clocks, in the mode its rows were filled in, and the
  first new frame and the 11 after it carry the invalid flag. Without a
  switch since reset no frame is invalid.
* In every read clock, tap k of branch group b (branches 4b to 4b + 3) reads
  word w of the bank that holds window row r, counted from the bank of the
  frame's first row, with 3ur + w = 4uk + b, w < 3u and r < 16, where
  u = M/16. This is sample kM + p of the window for branch p = 4b, which
  lies in hop row m + floor((kM + p)/D). The first branch group of frame m is
  (m mod 4) M/16, and the groups then wrap at M/4.
* The 12 taps read 12 different banks, and none of them is the bank being
  written in that clock.
* Every word is written into the bank of the row it belongs to.

Assumptions: the ingest acknowledges only a pending switch request, either
with the last word of a row or before any word of the current mode, and the
last word of a row comes at least M/4 clocks after the last word of the row
before (one beat of three samples per clock at most), or M/4 - 1 clocks after
a switch that had no sample of the old mode. The word contents, the gap
marks, commits, shadow configurations, coefficient writes and the FFT's idle
flag are free.

Bounded wait (``formal_wait``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The wrapper sees a grant as a new job on the fetcher port. An instance waits,
in the wrapper's terms, while it has a ready job, is not being killed and has
a credit that is not negative (the scheduler's ``ready_r`` and ``credit_r``).
The clock of its own late payment, in which the scheduler does not grant it,
does not end the wait, and a late payment that takes its credit below zero
does. The wrapper counts the grants to other instances during each wait and
records which instances they went to. It checks that a waiting instance sees
at most 3 grants to others (``WAIT_GRANTS``, NUM_INST - 1) and no instance
granted twice, which is the bound stated under Scheduler in the interface
specification, and that a grant goes only to a ready instance that is not
being killed and not paying late. It also checks that the scheduler grants
in the clock after an eligible instance finds the fetcher free, and that
every credit stays between minus and plus 2^21 half clocks (one largest job)
in every clock after reset.

For the tree mode the wrapper checks the late payment. When a tree job ends
after E clocks against its charge N with E above N, exactly its own instance
pays 2 (E - N) half clocks, in the clock after the job's end, which is the
first clock in which a job can be decided, and no instance pays late at any
other time. A job stopped at the time limit pays nothing, because its fault
returns the credit to zero. No instance is granted in the clock of its own
payment (``c_grant_paid``), so every grant sees a credit that holds every
payment due. The overrun is also checked against 41,472 clocks, the bound
stated in the interface specification, which holds only if the scheduler's
charge of a tree job stays within that of the longest job. With the four-times
limit below, this bounds an overrun to 4 max(N, K_block) - N engine clocks.

Assumptions: the executor's contract. A tree job that the engine takes holds
the executor up to and including the clock in which the job ends, and
meanwhile the engine is not ready for a job, so no job is decided. The
executor hands the scheduler the end in that clock and reports it a clock
later. The end names the job's instance and comes at the latest when the job
has run 4 max(N, K_block) clocks, with N the charge of the taken job (rule 6).
``cor_dedisp`` gives the scheduler the executor's job ready, which is low
while a job is active, and ``formal_wait.limit`` proves the rest of the
contract on the executor's job control. Configurations, loads, ring fill
levels, instance states, restarts, faults, tree mode bits, tree job lengths
and fetcher stalls are free, so the proof covers any mix of direct and tree
jobs, overruns and restarts. A job is handed on in the first clock in which
the engine is ready for one.

Tree job time limit (``formal_wait.limit``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The second task proves the executor's side of that contract on
``cor_dedisp_tree_plan``, which takes the granted jobs, counts their time and
stops them. The wrapper counts each taken job's clocks itself, from the later
of its grant (the clocks the job waited are part of the job) and the first
clock in which the direct job before it no longer holds the engine, and sets
the limit to 4 max(N, K_block) from the job's own charge. It checks that the
unit takes no job while one is active, that every end it reports names the
job's instance and the clocks the wrapper counted, that no job is still
running once its count has passed the limit, and that a job stopped by the
limit reports exactly the limit and faults its instance with a plan cause.
The cause is rule 6, unless an entry of the job fails its plan check in the
same clock, which is then reported instead. The induction lemmas tie the
unit's own count, limit and instance to the wrapper's.

Assumptions: a job is taken at most 4 K_block - 1 clocks after its grant and
has a charge that is not zero. ``cor_dedisp`` takes a tree job in the clock
after its grant and asserts it (``a_tree_taken_at_once``). Entry beats, entry
read handshakes, refusals, drops, the adder's last sums, kills, the issue's
ready and the direct job's busy flag are free.

Memory windows (``formal_window``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The solver tags one request that the port takes from a client. The wrapper
counts the requests taken and not yet decided, which the port decides in
order, and checks the tagged one when it is decided. The port must pass it
exactly when its owner is known and enabled, its start lies at or above the
window base, its end at or below base plus size, its address is beat aligned
and it stays inside one 4 KB page. A pass must issue the same address and
length with the client's ID in the same clock, and a refusal must fault the
owner. Every new burst on the address channel must match a pass. The proof
runs with the caps and priority of the write port and of the read port. The
write port has all seven write clients of the memory manager, the tree row
write (ID 6) with its cap of 6 among them, and the read port its four read
clients, the tree read (ID 11) with its cap of 14 among them, so the window
check covers the tree clients' bursts as it does every other client's. The
wrapper also counts each client's bursts from the grant to the completion or
the refusal, wherever they are in the port (check stages, address channel or
issued), and checks that the port's own count equals it and never exceeds
the client's cap. The wrapper writes the caps out as ``cor_mem`` sets them,
so a change of a cap in ``cor_mem`` must be copied to the wrapper.

Assumptions: the windows and their enables hold still, because a window
changes only with a restart of its instance, and a completion names only a
client with an issued burst. Client requests and the address channel's
ready are free.

Pins and quotas (``formal_pins``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``formal_pins.seq`` models the writer's reservations on the sequencer. The
writer reserves a segment through the table, moves only to a segment the
sequencer has reserved for it, and reserves again only after a move. The
proof checks that the writer's current segment, its reserved segment and a
segment at the moment its reservation succeeds are never pinned, and that
each instance's pin bitmap holds exactly the pins its walk has set since its
last unpin. Reservations, closes, dump reads and pin reads race freely, so
the case where a pin read and a reservation meet on one segment is covered.

``formal_pins.walk`` checks on the walk that an instance never holds more
pins than the quota its span was accepted with, that every pin set has room
under that quota, and that the walk reports the pins it holds.

Assumptions: the writer clears the table only with no operation waiting and
holds one reservation at a time; the walk sets a pin only on a slot the
sequencer has just read and found holdable; the trigger unit accepts a span
only for an instance that holds none; the dump scheduler ends a span only
after its walk is done. These are the contracts of ``cor_ring_writer``,
``cor_ring_walk``, ``cor_ring_trig`` and ``cor_ring_sched``, which are not in
the proofs. A quota cut while segments are pinned takes effect for the next
span, which admission counts at the larger of the new quota and the pins
held. That rule lives in the register block and is not proved here.

Candidate queues (``formal_queue``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Push, pop and candidate data are free, including a push and a pop in one
clock, a push to a full queue and a pop of an empty one. The solver tags two
accepted entries, the second after the first. Each records how many entries
were ahead of it and must be at the head with its own data when that count
reaches zero, and the first must leave before the second. The level shown to
software must be 0 or the true count, an entry must be visible two clocks
after the clock that pushed it, and the queue must report full exactly when it
holds 64 entries. At 64 entries of 128 bits the FIFO uses its RAM path, as
the shipped 256 entries do, so the proof covers the prefetch buffer and the
register file macro models.

Halved tree sums (``formal_halve``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The interface states that a halved sum of two 16-bit values never clamps, so
the test plan's cover point ``cover_tree_halved_sat`` can never be hit. The
wrapper checks this on the tree adder: no lane of a word whose entry has the
halve bit set has clamped when the word leaves the clamp stage. The two
source buffers are replaced by a module with the RAM wrapper's ports whose
read words take any value in any clock, so every pair of 16-bit sources is
inside the proof. Entry descriptions, slot flags, kills and the write and
root backpressure are free as well.

Assumptions: none beyond reset.
Tree write table (``formal_tree``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The tree executor enters a non-root entry in its table of unanswered row
writes when it issues the entry, and holds back any later entry of the same
instance that reads a row slot named in the table. The proof joins the
issue unit, which owns the table, and the row write unit, which frees its
entries. The solver tags one row write at its entry's issue. The wrapper
computes the slot it writes, and the slots every later entry reads, from the
plan fields by the rules of the interface specification (row r with ring
length L keeps block b in slot r + (b mod L), and source B with shift s
reads blocks b - ceil(s/256) and, unless s is a multiple of 256, the block
after it). It follows the write's request through the write unit's queue and
the port's decisions and responses, which come in order, by counting. It
checks these properties.

* No entry of the tagged write's instance that reads its slot is issued
  until memory has answered the write, unless a kill of the instance came
  first (``c_no_read_unanswered``).
* A refused write faults its instance in the next clock and has left the
  table one clock later (``c_refuse_faults``, ``c_refuse_leaves``).
* A kill leaves no entry of the instance that holds reads back
  (``c_kill_drops``), no request of a write that the kill reached is handed
  to memory after the kill's clock (``c_no_write_after_kill``), and the
  instance stays write-busy, the scheduler's condition for starting its new
  stream, until every issued write is answered or dropped
  (``c_write_busy``).

The induction needs lemmas, each asserted as well: the tagged write stays in
the table until it is answered, each busy table entry is in exactly one
place (waiting for its row, in one of the write unit's three queues, or
being released), the queues hold the tagged write at the place the wrapper's
counts give it, and the issue unit's slot keys are those of the current job.

Assumptions: the contracts of the units around the pair. The plan checks
hand on only entries of the current job that passed rule 4, and a job keeps
its instance and block until the next job is taken, which counts the job
number up by one. The adder sends a row's request only for an entry that
waits for its row and after it has reserved room with a start, sends eight
beats per row, and drops a row only after a kill of its instance. The port
decides the taken requests in order, one per clock, answers the passed ones
in order (one AXI ID), and holds at most as many writes of the client as the
table has entries (its cap is 6 at the shipped 16 entries). The adder's
choice of which waiting row to send is free, so any order of rows is
covered. Kills, resource stalls and source read completions are free. The
row data is zero, because it does not reach the table.

Concurrent assertions in the units
----------------------------------

=================  =========================================================
Proof              Assertions
=================  =========================================================
``formal_frames``  ``cor_ingest``: ``a_word_order``, ``a_mode_start_row`` and
                   the row and switch checks; ``cor_pfb_hist``: no bank read
                   and written in one clock, taps in distinct banks;
                   ``cor_pfb``: the row and word each tap reads
                   (``g_tap_row_check``)
``formal_wait``    ``cor_dedisp_sched``: ``a_bounded_wait``, ``a_wait_grants``,
                   ``a_grant_ready``, ``a_credit_range``, ``a_late_after_end``,
                   ``a_late_own``, ``a_late_amount``, ``a_late_bound``,
                   ``a_grant_paid``;
                   ``cor_dedisp_tree_plan``: ``a_limit_bound``,
                   ``a_limit_value``, ``a_limit_fault``; ``cor_dedisp``:
                   ``a_tree_taken_at_once`` for the scheduler's contract
``formal_window``  ``cor_mem_port``: ``a_issue_in_window``,
                   ``a_no_page_cross``, ``a_client_bound``
``formal_pins``    ``cor_ring_seq``: ``a_reserved_unpinned``,
                   ``a_current_unpinned``, ``a_pin_not_writer``;
                   ``cor_ring``: ``a_written_unpinned``, and
                   ``a_span_end_walked`` for the dump scheduler's contract;
                   ``cor_ring_writer``: ``a_one_reservation`` and
                   ``a_move_reserved`` for the writer's contract;
                   ``cor_ring_walk``: ``a_within_quota``, and
                   ``a_start_idle`` for the trigger unit's contract
``formal_queue``   ``cor_sifter_queue``: ``a_tracked_level``,
                   ``a_tracked_head``, ``a_no_push_full``
``formal_halve``   ``cor_dedisp_tree_add``: ``a_halved_no_clamp``
``formal_tree``    ``cor_dedisp_tree_issue``: ``a_no_read_after_unanswered``,
                   ``a_no_read_of_held_slot``, ``a_table_place_free``,
                   ``a_release_leaves``, ``a_kill_drops_entry``,
                   ``a_write_busy_held``;
                   ``cor_dedisp_tree_write``: ``a_refuse_release``,
                   ``a_answer_release``, ``a_no_dead_write``
=================  =========================================================

Limits
------

* ``formal_frames.hist`` assumes the ingest's row spacing of M/4 clocks.
  ``formal_frames`` proves the fixed delay from a row's last beat to its last
  word, from which the spacing follows, but the two proofs are not composed
  in one model. The hist task takes the drained condition from the filter
  itself. It has no cover task, because the first frame
  needs at least four rows of 64 beats, deeper than a bounded search reaches
  in the time of ``make formal``. A copy of the filter with the first branch
  group taken from the row count without the + 1 failed the induction step
  on the tap check, but no trace from reset was produced for it.
* ``formal_pins`` proves the sequencer and the walk separately under the
  writer's and the walk's contracts. The composed ring (writer, sequencer,
  walk, trigger unit) is not proved, and the contracts are checked only by
  the assertions listed above, in simulation.
* ``formal_window`` proves the check in ``cor_mem_port``. It does not prove
  that the clients' address makers never produce a burst that the port
  refuses.
* The wrappers compare row numbers modulo 256 and hold the windows still.
* ``formal_tree`` runs with a write table of 4 entries, so the write unit's
  decision and answer queues are 4 deep as well. ``formal_tree.shipped`` runs
  the same wrapper at the shipped 16 entries, outside ``make formal``.
* In simulation, ``cor_dedisp_tree_issue`` keeps a shadow of its table keyed
  by the slots computed from the plan fields and checks at every issue that
  the entry reads no slot of an unreleased row write of its instance
  (``a_no_read_of_held_slot``). That a table entry is released only by its
  answer, its refusal or a drop after a kill is proved by ``formal_tree``
  alone, because the unit assertions of ``cor_dedisp_tree_write`` check the
  release against the write unit's own queues.
* ``formal_tree`` takes the adder, the plan checks and the port from their
  contracts. The adder's contract (a request only for a row whose entry
  waits, a drop only after a kill) is not checked by an assertion in
  ``cor_dedisp_tree_add``, and the composed executor is tested by simulation
  only. The proof compares slot numbers, not addresses, so it relies on the
  issue unit's address of slot k being the state offset plus 512 k, which
  the unit tests check.
* ``formal_wait`` assumes that no job is decided while a tree job runs, as
  ``cor_dedisp`` does. A scheduler that decided jobs during a tree job would
  need the proof again. The wait is bounded in grants, not in clocks, because
  the length of a direct job depends on the memory.
* ``formal_wait`` and ``formal_wait.limit`` meet at the executor's contract
  but are not composed in one model. The scheduler's grant, the take in
  ``cor_dedisp`` one clock later and the executor's end report are joined
  only by the assertions listed above, in simulation.

Stokes merge buffers (``formal_stokes``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The wrapper drives the merge's beat and close ports as the packers do
under the rate rule and checks that no formed beat arrives at a full merge
buffer, that no buffer holds more than four beats, and that no beat arrives
while its instance's closing beat still waits. The proof is bounded at
depth 16 from reset, with the frame phase free at the start. The cover task
reaches a full buffer of the N_f = 1 instance in 12 clocks. With buffers of
three beats the bounded check fails at 11 clocks: three instances are cut
one or two clocks after a beat, and each closing beat takes a move while the
N_f = 1 instance forms a beat every other clock.

Assumptions: each instance has one N_f of 1, 2, 3, 4, 6, 8, 12 or 16, or
none, held for the whole trace, and the sum of 48/N_f is at most 96. Beats
of an instance fall on the last clock of its beat periods of 2 N_f clocks on
a frame grid that all instances share, and a close comes alone, after a beat
of its packet. After a close the next beat comes at least 16 + 2 N_f clocks
later. Beat contents, close flags and tready are free.
