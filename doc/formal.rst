Coriander-FRB formal proofs
===========================

Five properties of the block are proved with SymbiYosys on the units that own
them. Each proof wraps its unit in a module under ``dv/formal/<proof>/``,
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
``--proof NAME``        run only this proof (repeatable)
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
   * - ``formal_window.write``
     - ``cor_formal_window``, ``cor_mem_port`` as the write port
     - shipped (6 clients)
     - smtbmc bitwuzla
     - unbounded, k-induction at depth 6
   * - ``formal_window.read``
     - ``cor_formal_window``, ``cor_mem_port`` as the read port
     - shipped (3 clients)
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

Every proof but ``formal_wait`` also has a cover task, run by ``make formal``
as ``formal_frames.cover``, ``formal_window.cover``, ``formal_pins.seq_cover``,
``formal_pins.walk_cover`` and ``formal_queue.cover``. A cover task passes
only when a bounded search reaches every cover statement at the end of its
wrapper, which shows that the cases the checks are written for can happen
under the wrapper's assumptions. The window cover runs on the write port. The
covers reach a tagged
sample in the second row of a mode, a gap inside a row and at a row start, a
switch after a full row, a tagged request passed and refused, two tagged
queue entries popped in order, a push and a pop in one clock, a pin set while
the writer holds a reservation, a refused reservation, a walk at its quota
and a cut walk. A bounded search for ``formal_wait`` did not reach a grant to
a third instance while the first still waited within 300 s, so that proof has
no cover task.

All thirteen tasks pass. ``make formal JOBS=2`` took 94 s of wall time and
188 s of processor time. The frames cover takes 69 s of it, the history task
21 s, and every other task between 2 s and 27 s.

Each proof was also run once against a copy of the design with a planted
fault, to show that its checks can fail: the ingest's lanes swapped in one
word, the round robin starting at the last granted instance, a window end
check 64 bytes too wide, the sequencer's reservation check removed, the
walk's quota compare relaxed to at most, and the queue FIFO reading its tail.
Each fault failed its proof, with a counterexample of 3 to 16 clocks.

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

The wrapper sees a grant as a new job on the fetcher port and records, for
each instance that is eligible (ready with a credit that is not negative, the
scheduler's own ``eligible``), which other instances were granted while it
waited. It checks that no instance is granted twice while another waits
eligible, that a grant goes only to a ready instance that is not being
killed, and that the scheduler grants in the clock after an eligible
instance finds the fetcher free. Configurations, loads, ring fill levels,
instance states, restarts, faults and fetcher stalls are all free, so the
proof covers any mix of job sizes, stalls and restarts. The tree mode bit of
each configuration, the tree job ends and the tree row writes in flight are
free as well, so tree instances, their late payments and their waits after a
restart are inside the proof. A job is handed on in the first clock in which
the engine is ready for one. The proof also checks that every credit stays
between minus and plus 2^21 half clocks (one largest job) in every clock after
reset.

Assumptions: none beyond reset.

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
runs with the caps and priority of the write port and of the read port.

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
``formal_wait``    ``cor_dedisp_sched``: ``a_bounded_wait``, ``a_grant_ready``,
                   ``a_credit_range``
``formal_window``  ``cor_mem_port``: ``a_issue_in_window``,
                   ``a_no_page_cross``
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
