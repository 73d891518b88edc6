Coriander-FRB architecture
==========================

Coriander-FRB is a real-time transient search block for a radio telescope
backend. It takes two polarizations of complex 8-bit samples at three samples
per clock, splits them into 256 to 4,096 oversampled channels, searches the
channel power for dispersed pulses in four independent instances, and keeps
the channelized voltages in external memory so that the data around a strong
candidate can be sent on for coherent dedispersion. Everything runs on one
450 MHz clock with one synchronous reset.

Data flow
---------

::

   ADC X, Y --> ingest --> polyphase filter --> FFT --+--> requantizer --+--> channel stream
                                                      |                  |
                                                      |                  +--> ring writer -+
                                                      |                                    |
                                                      +--> detector --> normalizer -+      |
                                                                                    |      |
                                                                                    v      v
   control <--> registers                                      AXI4 memory <--> memory manager
                                                                                  |       ^
                                                                                  v       |
                                          dedispersion engine <-- window fetch ---+       |
                                             |                                            |
                                             +--> boxcar --> sifter --> candidate queues  |
                                                               |                          |
                                                               +--> triggers, pins --> dump reader --> dump stream

The channelizer path never stalls. The ingest checks the sample counters,
flags gaps and packs samples into hop rows of 3M/4 samples. The polyphase
filter keeps 17 hop rows of history per polarization and computes one frame
of M branches in M/4 clocks from 12 taps per branch, with the circular shift
that keeps channel phase continuous. The FFT is a four-lane pipeline with a
bypassable radix-3 stage followed by up to 12 radix-2 stages, and delivers the
channels in natural order from a double-buffered reorder buffer. The radix-2
stages are delay feedback stages with one feedback delay per lane, except
the last two, which work across the lanes and round once together. Every
stage rounds half to even. The requantizer applies a gain per
channel and feeds both the inversion stream and the voltage ring.

The search path taps the FFT output before the gain. The detector forms the
power of both polarizations with truncated squarers and sums it over N_f
channels and N_t frames for each instance, in saturating 32-bit sums. The
normalizer removes each channel's running mean, divides by its running
standard deviation through a 192-entry reciprocal square root table, flags
interference by spectral kurtosis, and writes 8-bit samples into the
instance's filterbank ring in memory. The dedispersion engine reads those rings
back in blocks of 256 samples and sums 64 output samples of one DM trial per
clock. Boxcar filters of widths 1 to 128 find peaks, the sifter clusters them
into candidates, and candidates above a dump threshold pin ring segments that
the dump reader then sends out.

The boxcar stage takes one drained beat of 16 samples per clock, so a trial's
block of 256 samples passes in 16 clocks. Each trial has a record in memory
with its last 128 samples and its running statistics. The record prefetch
follows the order in which the engine starts blocks and keeps up to eight
records in flight. While one trial drains, a loader turns the next trial's
history into running sums, so the next trial's first beat is taken in the
clock after the last beat of the current one. A record is checked out when
its trial starts and stays checked out until its write-back is answered, and
no read of it is issued meanwhile. A restart holds back only the trials of
the restarted instance until its stream end has gone out. The prefetch
issues no read for an instance that is idle or faulted, except the record
that a row already in the drain asks for.

Every drained row carries its trial's sweep, which a direct job sets to 0.
The drain sequencer counts each instance's blocks since its restart or DM-grid
change in a 6-bit counter that saturates, and keeps a trial in warm-up for
W + ceil(sweep / 256) blocks, at most 47. A trial in warm-up makes no peak and
seeds its statistics again in every block. The sweep travels in the row's
tag, and the stage before the peak event subtracts it from the peak's time at
the bottom of the band, so the event's sample refers to the top of the band.
The event carries the sweep on to the sifter.

The sifter takes a peak in three clocks. The first applies the block's
tolerances to the peak's DM and sample range. The second compares the peak
with all 16 clusters of its instance at once and finds the weakest cluster
by comparing every pair of best S/N values. The third picks the first
matching slot, else the first free slot, else the weakest, and writes only
that slot. Each cluster is a register of its own with its own load enable, so
no memory is inferred. A cluster keeps the sweep of its best peak, and a
trigger request carries it to the ring. The candidate queue does not hold it.

Each instance has its own normalizer, which takes up to 4 channels per clock
and runs three pipelines side by side on the same beats. The statistics
pipeline reads a channel group's mean and variance from a two-port RAM, forms
the 8-bit samples and writes the state back 8 clocks later. The SK pipeline
keeps each channel's shift and sums S1 and S2 over the current window in a
second two-port RAM, and at the window's last sample it copies the final sums
to a single-port close RAM. The window test then walks the closed channels,
one every 9 clocks, through one pipelined 26 x 26 multiplier. Its 9 limb
products per channel form n S2 - S1^2 and both sides of the two bound
comparisons exactly, so the test needs no divider and no wide multiplier. A
window of 4,096 channels is tested in about 37,000 clocks, well inside the
262,144 clocks that the shortest window lasts at M = 4,096. The flags go into a
flag memory of 64 windows in words of 64 channels, which the engine reads one
word of 32 channels per clock through a lookup port with a latency of two
clocks. While SK is enabled, the normalizer reports to the engine only samples
whose windows have been tested. Zero-DM sums each sample over its channels as
the row enters the corner turn, divides the sum by C with a shift and, for the
radix-3 sizes, a multiply by 171 / 512 that is exact over the possible range,
and subtracts the mean as the tile is read out.

The corner turn holds two row tiles of 16 samples in 16 one-read one-write
banks, one per sample position, and the writer reads a full tile out as C/4
beats while the next tile fills the other half. Each half keeps its own beat
count. A restarted stream starts in the half after the old stream's last
sample, so a full tile of the old stream can still be written out behind the
restart while the new stream fills the other half. The writer takes the
restart only once no full tile of the old stream remains, and until then the
instance reports no ring sample to the engine. A stop, a fault, a restart
that moves the instance's window, or a new stream that fills its first tile
before they have gone out drops those tiles instead.

The writer keeps two values of its next tile in registers and steps them at
the end of each tile: the tile's start address in the window and the first
sample that the tile overwrites, which is 16,384 samples before its own first
sample. A tile's request address is then a register load, and the overrun
check compares the oldest sample still needed, as the engine reports it,
directly with a register. The check refuses the write in the clock in which it
fails, and the overrun reaches the instance's fault logic from a register one
clock later.

Units
-----

=========================  ===================  ===========================================
Unit                       Module               Contents
=========================  ===================  ===========================================
Ingest                     ``cor_ingest``       counter check, gap and one-polarization
                                                events, hop-row packing, mode switch point
Polyphase filter           ``cor_pfb``          history banks, coefficient store with half
                                                storage, 12-tap sum, circular shift, mode
                                                change sequencing
FFT                        ``cor_fft``          radix-3 stage, single-delay feedback
                                                radix-2 stages, truncated twiddle
                                                multipliers, borrow-save constants,
                                                scaling and saturation, reorder buffer
Requantizer                ``cor_requant``      gain tables, 8-bit rounding, output FIFO
                                                with whole-frame drops
Detector and integrator    ``cor_detect``       truncated squarers, channel and time sums
                                                for four contexts
Normalizer                 ``cor_normalize``    running statistics, reciprocal square
                                                root table, spectral kurtosis, zero-DM,
                                                corner turn, filterbank writes
Dedispersion engine        ``cor_dedisp``       scheduler, delay table, window fetch,
                                                64-lane accumulators, tree executor
Boxcar and threshold       ``cor_boxcar``       record prefetch, history loader and
                                                write-back, boxcar sums, S/N, peaks
Sifter                     ``cor_sifter``       clusters, block quota, candidate queues
Voltage ring               ``cor_ring``         ring writer, segment table, pins, token
                                                buckets, dump reader
Memory manager             ``cor_mem``          AXI4 master, client arbitration, window
                                                checks
Control                    ``cor_regs``         AXI4-Lite slave, shadow registers,
                                                admission, counters, interrupts
=========================  ===================  ===========================================

Shared types, widths and states are in ``cor_pkg``, and register offsets in
``cor_regs_pkg``. RAMs are reached only through the single-port and 1R1W
wrappers, which map arrays above 4,096 bits to the ASAP7 SRAM macros. Every
size comes from a package parameter, so tests and proofs can build the block
small.

Source files
------------

Every module has a file of its own under ``rtl/``, named after the module, and
the file lists (``rtl/*.f``) give the compile order. The ASAP7 macro tiling
and the simulation models of the macros (``fakeram7_*`` and
``fakeregfile_*``) are under ``rtl/asap7/``, and the lint waivers are in
``rtl/cor_waivers.vlt``.

==========================  ========================================================
Module                      Contents
==========================  ========================================================
``cor_top``                 top level, connects the units
``cor_top_checks``          port handshake checks, in simulation only
``cor_pkg``                 shared types, widths, states and sizes
``cor_regs_pkg``            register offsets, values and field positions
``cor_ingest``              counter check, gap and one-polarization events, hop-row
                            packing
``cor_pfb``                 polyphase filter and mode change sequencer
``cor_pfb_hist``            17 history banks of one hop row each
``cor_pfb_coef``            coefficient store in half storage, active and shadow
                            banks
``cor_pfb_mac``             12-tap multiply and sum, rounding and saturation
``cor_fft``                 FFT pipeline, scaling schedule and saturation flags
``cor_fft_pkg``             FFT datapath types
``cor_fft_const_pkg``       twiddle and borrow-save digit tables, written by
                            ``rtl/gen/cor_fft_gen.py``
``cor_fft_r3``              radix-3 decimation-in-frequency stage
``cor_fft_sdf``             radix-2 stage with a delay feedback per lane
``cor_fft_track``           frame position after a stage delay
``cor_fft_twstage``         twiddle rotation after a stage pair or the radix-3 stage
``cor_fft_twgen``           twiddle lookup from octant tables
``cor_fft_cmul``            truncated complex twiddle multiplier
``cor_fft_rot8``            eighth-turn rotator with borrow-save constants
``cor_fft_r4``              last two radix-2 stages, across the lanes
``cor_fft_reorder``         reorder from bit-reversed to natural channel order
``cor_requant``             gain tables, 8-bit rounding, output FIFO and channel
                            stream
``cor_detect``              detector and integrator, one context per instance
``cor_detect_pkg``          detector widths and squarer truncation
``cor_detect_power``        Stokes I from four squarers per channel
``cor_detect_square``       VCT-truncated squarer
``cor_detect_context``      channel and time sums of one instance, excision
``cor_normalize``           normalizer of one instance
``cor_normalize_pkg``       normalizer widths and constants
``cor_normalize_stats``     running mean and variance, normalized samples
``cor_normalize_rsqrt``     reciprocal square root table
``cor_normalize_sk``        SK window sums
``cor_normalize_sk_close``  SK window test and flag memory
``cor_normalize_mul``       pipelined 26 x 26 multiplier of the window test
``cor_normalize_ring``      corner turn and filterbank ring writes
``cor_normalize_zero_dm``   zero-DM mean of each instance sample
``cor_dedisp``              dedispersion engine
``cor_dedisp_pkg``          engine types
``cor_tree_pkg``            tree plan entry and executor types
``cor_dedisp_sched``        job scheduler, credits, late payments and grants
``cor_dedisp_sched_desc``   block descriptor of one instance
``cor_dedisp_sched_tree``   tree job split and nominal charge of one instance
``cor_dedisp_fetch``        window fetch reads
``cor_dedisp_delay``        delay table and channel delays of a job
``cor_dedisp_beat``         placement of fetched beats in the window buffer
``cor_dedisp_sk``           window buffer writes with SK zeroing
``cor_dedisp_window``       window buffer of two halves
``cor_dedisp_accum``        64-lane accumulators and the bank of tree root rows
``cor_dedisp_drain``        drain of finished rows and root rows to the boxcar stage
``cor_dedisp_tree``         tree dedispersion executor
``cor_dedisp_tree_plan``    tree job control, entry reads and plan checks
``cor_dedisp_tree_issue``   tree entry issue, write table and leaf halves
``cor_dedisp_tree_read``    tree entry and state row reads
``cor_dedisp_tree_leaf``    leaf copies from the window buffer
``cor_dedisp_tree_add``     tree source buffers, sums, halving and saturation
``cor_dedisp_tree_write``   tree row writes and their answers
``cor_boxcar``              boxcar and threshold stage
``cor_boxcar_pkg``          boxcar stage types and constants
``cor_boxcar_fetch``        record prefetch
``cor_boxcar_core``         boxcar sums, S/N and running statistics
``cor_boxcar_seq``          drain sequencer
``cor_boxcar_hist``         record loader, history into running sums
``cor_boxcar_snr``          S/N, threshold and peak events
``cor_boxcar_core_stats``   statistics update and record contents
``cor_boxcar_writer``       record write-back
``cor_sifter``              clusters, block quota and trigger requests
``cor_sifter_pkg``          sifter types
``cor_sifter_match``        comparison of a peak with the clusters
``cor_sifter_queue``        candidate queue of one instance
``cor_ring``                voltage ring, triggers and dumps
``cor_ring_pkg``            ring types
``cor_ring_writer``         ring writer
``cor_ring_buffer``         burst buffer of the ring writer
``cor_ring_reserve``        reservation of the next segment
``cor_ring_pick``           next unpinned segment finder
``cor_ring_landing``        count of finished slots
``cor_ring_seq``            segment table sequencer and pin bits
``cor_ring_trig``           trigger span, checks and token buckets
``cor_ring_walk``           pin walk over the slots of a span
``cor_ring_sched``          dump packet scheduler and headers
``cor_ring_dump``           dump mover
``cor_ring_dump_out``       output queue and port of the dump stream
``cor_mem``                 memory manager, AXI4 master
``cor_mem_port``            request arbiter and window check of one direction
``cor_mem_fifo``            RAM-backed stream FIFO
``cor_regs``                control registers, read and write decode
``cor_regs_axil``           AXI4-Lite slave
``cor_regs_global``         global registers, mode commit and ring enable
``cor_regs_inst``           register group of one instance
``cor_regs_admit``          commit admission checks
``cor_regs_admit_scan``     admission sums and window compares
``cor_regs_divider``        serial restoring divider
``cor_regs_counter``        saturating event counter
``cor_fifo``                synchronous FIFO
``cor_ram_sp``              single-port RAM wrapper
``cor_ram_1r1w``            two-port RAM wrapper, one read and one write port
``cor_asap7_pkg``           table of the ASAP7 macros the wrappers use
``cor_asap7_sp_tile``       tiling of single-port macros
``cor_asap7_rf_tile``       tiling of two-port register-file macros
==========================  ========================================================

Memory layout
-------------

External memory holds one ring window and one window per instance. Software
chooses the bases and sizes, and the block checks every burst against them.

=====================  =========================================================
Window                 Contents
=====================  =========================================================
ring                   NSEG segments of 2^SEG_LOG2 bytes, filled with the
                       requantized stream in time slots and skipped by the
                       writer while pinned
instance               the filterbank ring of 16,384 samples of each of its C
                       channels (16 C bytes per row tile of 16 samples), then
                       one 320-byte boxcar record per DM trial, and for a tree
                       instance the plan and the state area of its rows
=====================  =========================================================

Software writes a tree instance's plan into its window before the commit,
and the engine reads it again for every block. The state area needs no
initial value, because the executor reads every sample before the stream's
start as 0 and a plan writes each row before it reads it. The interface specification gives the steps, under
Setting up a tree instance, with the reference builder's layout of the plan
and the state area behind the records.

The memory traffic at full rate fits the port's one beat per clock in each
direction with room to spare. The ring writer needs a quarter of the write bandwidth and
has priority. The filterbank writes of all instances together need at most
another quarter. The window fetch usually needs less than a tenth of the read
bandwidth, and the admission rule charges an instance for its fetch time when
fetch would take longer than compute. Dumps use what is left, limited by each
instance's token bucket.

Sharing the engine
------------------

The engine works on jobs of up to 64 consecutive DM trials of one block of one
instance. An instance is admitted only while the total load of the running
instances stays within 90% of the engine's clocks, and the scheduler shares the
engine by deficit round-robin on credits earned at each instance's admitted
load. Credits are counted in engine clocks, and the last granted instance goes
to the back of the round-robin order, so it takes another job at once only
when no other ready instance has a credit that is not negative. The
filterbank ring holds 64 blocks, which gives every admitted instance enough
slack to wait for the others' jobs. The sifter never stalls the engine,
so an instance flooded with interference loses only its own candidates.

The engine loads a block's descriptor, and a copy of the instance's whole
configuration, from the active configuration before it grants the block's
first job. It hands that copy to the boxcar stage and the sifter with the
block start, so the engine, the boxcar stage and the sifter search each block
with one DM grid and one set of thresholds. A commit that becomes active after
the load and before the first grant loads the descriptor again. The engine
registers the instance configurations and loads at its inputs for timing, and
it grants no job in the clock in which a changed configuration reaches its
scheduler, so a commit that becomes active in the clock before a first grant
still loads the descriptor again.

The fetcher loads one channel block of 32 channels into one half of the window
buffer while the accumulator works from the other half, and the accumulator
moves to the other half in the clock after a channel block's last row. The
fetcher keeps up to 14 reads of 8 beats in flight, which covers the 100 clocks
of memory latency with the 8 beats of each read and the request pipeline, so a
fetch-bound job is limited by the data bus. With two halves the fetcher runs
one channel block ahead, so a job's first window loads while the job before it
computes only its last channel block. Admission and the scheduler charge each
job for the part of that load that a short job before it may not cover.

Tree jobs share the scheduler, the credits, the window buffer, the
accumulator banks and the drain with direct jobs, but never overlap with
them. The scheduler decides the next job of either mode once the fetcher has
issued the reads of the last direct job and the executor has ended its tree
job. The executor takes a granted tree job at once and reads its entries and
state rows, but its leaf loads wait until the accumulator has released every
half that holds a direct job's window. A granted direct job waits until the
executor has released its halves and sent its last root row. A half
therefore never holds a direct job's window and a tree job's leaves at once,
and the buffer's one read port is never asked for twice in a clock. The
executor counts a tree job's time from its start, which is the end of that
wait when the direct job before it still computes at the grant, so the wait is
neither paid late nor counted towards the time limit. A tree job pays its nominal charge
at the grant and, at its end, every clock it took beyond it, in a clock in
which its instance is not granted. The scheduler splits each tree block into
jobs of at most 256 entries and 64 root entries in
``cor_dedisp_sched_tree``, a few clocks ahead of each grant, and keeps the
direct block descriptor in ``cor_dedisp_sched_desc``.

Each half of the window buffer (``cor_dedisp_window``) holds 32 channels of
one channel block and 1,024 samples of each. It is built of 8 banks of 4
lanes, one single-port RAM of 64 words of 16 samples (128 bits) each. Sample
u of channel c of the block lies in the tile T = floor(u / 16), in the unit
T mod 64, so a half keeps the last 64 tiles that were written into it. The
unit's low 3 bits choose the bank, the word address is 8 floor((c mod 32) / 4)
+ floor((T mod 64) / 8), the lane is c mod 4, and the sample is byte u mod 16
of the word, bits 8 (u mod 16) to 8 (u mod 16) + 7. A fetched beat of 4
adjacent channels is written into its 4 lanes at once. A read gives one word
from each bank for one lane, in the clock after the read, so 64 consecutive
samples of one channel come from 5 consecutive units in one read.

Tree executor
-------------

The tree executor (``cor_dedisp_tree``) runs one tree job at a time. It is a
unit of its own with ports in the memory manager's client style, placed in
``cor_dedisp`` beside the fetcher and the accumulators. Its read and write
clients are ports of the engine.

The executor reads the job's entries ahead in bursts of up to 8 beats into a
FIFO of 16 beats (64 entries) and checks each entry against the plan fault
rules in plan order, before it is issued. The issue stage takes one entry every
four clocks or so. It forms the slot of each source row and of the destination
row, compares the source slots with its table of unanswered row writes, which
holds 16 entries and is compared in parallel, and waits while one matches. It
then enters the destination in the table, takes one of 8 source slots, and
issues the source bursts. A state row source takes one burst of 8 beats, or 9
beats when its shift is not a multiple of 256, read as one burst where its two
block slots are adjacent in one 4 KB page and as two bursts otherwise. Read
data is written into the source slot as it arrives, so the read data path never
waits. The adder takes the oldest entry once all of its sources are in and its
output has room. It reads source A one beat and source B one beat ahead, moves
B by its shift within the beat, zeroes samples before the stream's start, adds,
halves and saturates one beat of 32 samples per clock, which is 10 clocks per
entry, and writes the row as one 8-beat burst or sends it as four root rows of
64 samples. A table entry leaves at the write's response, at its refusal, or
with a row that a kill dropped. A kill clears the instance's entries from the
table at once, and a response that arrives later frees the entry's place.

Leaves come through the window fetch and the window buffer. The executor asks
the fetch to load a channel block into a free half, reads the half through the
buffer's read port, and releases the half when no queued copy needs it and at
the end of the job. A half holds 1,024 samples of 32 channels, which is exactly
the leaf reach of 768 samples behind a block of 256, so one load of 512 beats
serves every entry on those channels, and the SK zeroing of direct mode applies
unchanged. The buffer is free while a tree job runs, so this takes no new
storage. The other choice, reading leaf tiles through the executor's own
client, needs 16 or 17 beats per leaf, each from a different tile row 16 C
bytes apart, so a leaf would take 16 or 17 single-beat bursts and a two-leaf
entry more than its 24 clocks under the read cap. It would also need a flag
lookup port and a per-beat zeroing step of its own.

The executor is built for one row entry every 24 clocks, and then reads 17
beats and writes 8 per entry, 0.71 and 0.33 beats per clock. The charge
K_row of the interface is 32 clocks, because a row write takes longer than
24 clocks while the ring writer and the filterbank writers run at their full
rates. With 100 clocks of memory latency an
entry holds its source slot about 150 clocks from the issue to the sums, so 8
slots keep about 6 entries in flight, and it holds its table entry about 300
clocks, so the table of 16 covers about 12. The reads in flight are then about
80 beats in 9 to 14 bursts. The executor keeps up to 16 reads in flight, and
the memory manager's cap for its read client must allow about 14 for the pace.

========================  ======================================================
Port group                Meaning
========================  ======================================================
``i_job``                 one granted job (``cor_tree_job_t``), taken only when
                          the previous job has ended
``i_prior_busy``          a direct job before the tree job still holds the
                          window buffer, so the job has not started
``o_job_end``             the job's end, clocks from its start (the job carries
                          the clocks it waited from its grant to its take) and
                          whether the four-times limit stopped it, once per
                          taken job
``i_kill``                per instance, drops its entries and table entries, and
                          its issued reads and writes complete unused
``o_write_busy``          per instance, a row write is still unanswered
``o_idle``                no job, no half, no source slot and no root row held
``o_busy_*``              instance and block of the job in progress
``o_plan_fault``          instance, rule and entry of a plan fault, rule 6 with
                          the job's first entry
``o_fault``               per instance, a refused burst or an error response
``o_sat_*``               clamped samples of one beat, for ``TREE_SAT_COUNT``
``o_rd_*``, ``i_rd_*``    read client, entries and state rows
``o_wr_*``, ``i_wr_*``    write client, 8-beat row writes with the window
                          decision of each request
``o_leaf_*``              channel block loads into a half and half releases
``o_win_rd_*``            window buffer reads, data in the next clock
``o_root``                root rows in trial order, with backpressure
========================  ======================================================

A channel block load (``cor_tree_leaf_load_t``) asks for stream samples
256 b - 768 to 256 b + 255 of the block's channels, placed in the half as in
direct mode (sample u in unit floor(u / 16) mod 64), with flagged SK windows
zeroed. ``i_leaf_loaded`` of the half rises when the load is complete, also
after a kill, and falls after ``o_leaf_release``. The executor names only an
empty half in a load, and releases only a loaded half. The fetcher takes a
load as a job of one channel block anchored three blocks before the tree
block, with every channel's tile range the whole 64 tiles, so its beats are
placed and their SK windows looked up exactly as a direct job's. The half is
marked as leaves, so the accumulator never takes it, and the fetcher goes
back to the half that its direct jobs use next once the load is issued.

A kill of an instance drops its entries at once. The executor passes over
the source bursts of the instance's slots, withdraws a waiting entry, source
or leaf request, and the fetcher withdraws a waiting leaf read, so no burst
of the instance is handed to the memory manager after the clock of the kill.
The leaf copies of the instance's slots are passed over too. A copy that was
taken before the slot's stale mark and still waits for its half is closed as
soon as the mark is set, because the half's load may have been withdrawn at
the kill and would never fill. The half is read only once it has loaded, so
such a copy has read nothing. An entry whose sums have begun finishes them.
Its row write is dropped with its beats, unless the memory client has
already taken its request, in which case the data still goes out as AXI
requires. The table entry of a dropped row leaves at once, that of a row on
its way at its response, and the scheduler grants the restarted instance no
job until ``o_write_busy`` has fallen, so no write of the old stream lands
after one of the new stream. Root rows of a killed job, and every root row
in the clock of a kill, leave with the stale mark.

Root rows go into an accumulator bank of their own, taken at a job's first
root row and handed to the drain at its last, so they reach the boxcar stage
in trial order as a direct job's rows do, with the trial's sweep in the drain
beat from a small memory beside the banks (0 for direct jobs). The
accumulator takes a root row into a register and writes it only while no
direct row is in its pipeline. A kill of the bank's instance hands the bank
to the drain at once as stale, which frees it, and the job's later root rows,
which the executor marks stale from a register, are dropped. For a tree
instance the scheduler reports 256 b - 768, or 0 in the first three blocks,
as the oldest sample it still needs, with b the block of the job in the
executor, of the job waiting to be taken, or the next block.

Voltage ring and dumps
----------------------

The ring writer (``cor_ring_writer``) fills one physical segment per time slot
and reserves its next segment one slot ahead, taking the next unpinned one
from a two-level priority encoder (``cor_ring_pick``) over the pinned bitmap.
A slot is finished once its close has reached the segment table and every
burst admitted before the close has been answered by memory, so a dump never
reads a segment ahead of its ring writes. The reservation (``cor_ring_reserve``)
and the count of finished slots (``cor_ring_landing``) are modules of their own
inside the writer. The writer forms the next burst address and the next
segment's address from registers beside the move decision, and the
reservation adds the ring base and the segment offset in two halves over two
clocks.

The segment table sequencer (``cor_ring_seq``) is the single port of the
1,024-entry table. It takes one operation per clock. Reservations and closes
of the writer are writes and go first, dump entry reads come next, and pin
reads of the walks take the remaining clocks. The pin bits of the four
instances are kept in flops beside the table, so a pin needs one table read
and no write. A pin is decided two clocks after its read, on the registered
entry, against the writer's current and reserved segments. A reservation
waits while a pin read of the same segment is still undecided, which takes at
most three clocks, so whichever reached the table first is seen by the other
and the writer's reservation is never held longer than that.

The trigger unit (``cor_ring_trig``) computes a request's span and segment
count in a ten-stage pipeline that takes one request per clock, then makes
the checks in one stage and charges the token bucket. Each bucket keeps 28
fraction bits, and the carry into the whole tokens is registered to keep the
28-bit add in one clock. For an instance whose tree bit is set when the
request enters the pipeline, where its other settings are taken, the span's
end counts the request's sweep in place of ceil(B(d) / 2^8). The walk (``cor_ring_walk``) reads one slot per clock
from a slot table written at every close, holding each slot's segment and its
first and last frames. Slots of the span go through a four-entry queue to the
sequencer, and the walks of different instances take turns. The dump
scheduler (``cor_ring_sched``) keeps each instance's pinned segments in slot
order in a list memory, builds the header of the next packet from the
segment's entry and hands the command to the dump mover.

The dump mover (``cor_ring_dump``) sends one packet for each command of the
ring control, which chooses the segment and builds the header. Its four-beat
output queue and the stream port are in ``cor_ring_dump_out``. It reads the
segment in bursts of up to 64 beats that end at 4 KB boundaries, keeps at most
two reads outstanding, and issues a read only when its 128-beat buffer has room
for the whole burst. It takes the next command while the current packet
drains, and packets leave in command order. A beat whose read had an error
response is sent as zero with ``tuser[2]`` set, and so is every beat of a
refused read. The memory manager does not say which read a refusal belongs to,
so a refusal that arrives while neither of two outstanding reads has returned a
beat marks both reads that way. Because each read holds its slot until its last
beat, two reads of 64 beats give at most 128 beats per memory latency plus 64
clocks. The ``ring_dump`` test measures 0.75 beats per clock at 100 clocks of
memory latency with ``tready`` held high.

Memory manager
--------------

The memory manager (``cor_mem``) serves seven write clients and four read
clients, each with an AXI ID of its own (see the memory port table in the
interface specification). The tree row write and the tree read client belong
to the engine and carry the owner of the tree job that issues the burst.
Each direction has one arbiter and window check (``cor_mem_port``) in three
stages. The grant reserves a place under the client's cap and the port's
limit, the next stage forms the burst's end and its owner's window limits, and
the third compares them and either loads the address register or refuses the
burst.

The engine's reads (window fetch, boxcar record prefetch and tree read) have
priority over the dump reader, because the memory returns read bursts in
about the order they were issued, so the read data channel is shared in
proportion to the beats in flight. A dump read waiting at the address channel
does not hold the engine back, but a dump read in flight does. The read
arbiter therefore grants the dump reader only when no engine read asks and the
engine holds fewer than 4 reads, one more than the record prefetch's cap, so
the prefetch alone never shuts the dump out. A dump request that has waited
1,024 clocks is granted ahead of the engine at the next free read place. This
keeps dumps moving while the engine is fetch-bound, at one read of up to 64
beats per 1,024 clocks at least, and bounds what they take from the engine
then to 1/16 of the read data channel. The rule itself is in the memory port
section of the interface specification.

Every taken request is answered to its client exactly once, in the clock after
its decision: as passed (``o_wr_req_pass``, ``o_rd_req_pass``) when its
address is issued, or as refused (``o_wr_req_fault``, ``o_rd_req_fault``).
A client's answers come in the order its requests were taken. A refused burst
frees its place at once, faults its owner and never reaches the port. The
beats of a refused write are still taken from the client and dropped, so the
client's data queue stays in step. The tree executor frees an entry of its
table of unanswered row writes at the refusal, or at the write response of a
passed write, so a refused row never holds a later read. Write responses and
read data go to the client named by the ID, and responses of one ID come back
in order.

Modes and restarts
------------------

A channelizer mode change lands at a hop boundary from shadow registers. The
frames that straddle it are marked invalid, 12 in all, and every running
search instance restarts its stream. The restart reaches the detector just
after the last old-mode frame, so the detector holds it until the old stream's
last whole sample has gone out, passes it on to the normalizer, the engine, the
boxcar stage and the sifter, and starts the new stream at the next frame.
An instance's own configuration changes
at its block boundaries without touching the other instances. At a restart
the engine drops the instance's jobs that have not started to drain and marks
the rows of a job already draining as stale, so the boxcar stage makes no peak
and writes back no record from them. Rows that the boxcar stage took before
the restart are still searched, and the sifter closes their blocks before it
drops the clusters of the block that the restart cut. Each block is searched
with the settings in force when the engine started it, which the boxcar stage
and the sifter keep per instance for the blocks started ahead of them. The
restarted stream writes its ring only after the old stream's reads have
completed. The normalizer starts its ring count again from zero some clocks
after the restart, and the engine starts no block of the new stream before
that, because until then the count is still the old stream's. The engine
registers the instance states for timing, so it kills the jobs of a stopped
or faulted instance one clock after the state changes, while a restart kills
them in its own clock. The engine gives each stream the delay bank that is
active when the stream starts, and every job reads the delay table from its
stream's bank. The old streams therefore keep the old table after the mode change
swaps the banks, until their restarts arrive, and the register block holds
delay table writes while any live stream reads the shadow bank. A fault in
one instance stops that instance only.

The ports, registers, formulas and ordering rules are given in the interface
specification.

This release
------------

Every unit is built and connected in the top level. The known issues list
the remaining shortfalls.
