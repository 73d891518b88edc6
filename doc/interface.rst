Coriander-FRB interface
=======================

Coriander-FRB channelizes two polarizations of a 1,350 MS/s complex stream,
searches the channelized power for dispersed pulses in up to four independent
search instances, and keeps the channelized voltages in a ring, from which it
dumps the segments that a strong candidate pins. You
control it through an AXI4-Lite register port, and it keeps its rings and
search state in external memory behind an AXI4 master port.

Clock and reset
---------------

==========  =========  =====  ================================================
Signal      Direction  Width  Meaning
==========  =========  =====  ================================================
``clk``     input      1      clock of every port and of the whole block
``rst_n``   input      1      synchronous reset, active low
==========  =========  =====  ================================================

Every port is synchronous to ``clk`` (450 MHz). ``rst_n`` is a synchronous,
active-low reset of the whole block, which has one clock domain. Input ports
carry the prefix ``i_`` and output ports the prefix ``o_``. Every valid
and ready output is low at each clock edge that follows an edge at which
``rst_n`` was sampled low, so no port accepts a transfer while the logic behind
it is in reset. This is what the first clock after reset means below. An
access in the second clock after reset is accepted normally.

Reset returns every unit to idle and drops all state in flight: frames in the
filter and FFT, the output FIFO, the ring writer, every instance stream,
candidate queues, pins, token buckets and AXI transactions. Registers take the
reset values of the register map. The contents of the coefficient, gain and
delay tables are not reset, so you must load them again before you rely on
them. The memory behind the AXI4 port and the sinks of both streams must be
reset together with the block, because a response or a transfer begun before
the reset is not expected after it.

A channelizer mode change and the restart of one instance are not resets. They
are described in their own sections.

Sample input
------------

Each polarization presents one beat of three complex samples per clock.

========================  =========  =====  ===================================================
Signal                    Direction  Width  Meaning
========================  =========  =====  ===================================================
``i_adc_x_valid``         input      1      beat present (no ready, the block never stalls it)
``i_adc_x_data``          input      48     sample k in bits [16k+15:16k], I in the low byte,
                                            Q in the high byte, k = 0 earliest, two's complement
``i_adc_x_count``         input      64     index of the beat's first sample
``i_adc_y_valid``         input      1      the same for the Y polarization
``i_adc_y_data``          input      48     the same for the Y polarization
``i_adc_y_count``         input      64     the same for the Y polarization
========================  =========  =====  ===================================================

A beat is accepted when both valids are high in the same clock. The first
accepted beat after reset sets the expected count. Every later accepted beat is
expected to carry X and Y counts both equal to the previous accepted X count
plus 3. A beat that breaks this is a gap. It is accepted, the stream is treated
as contiguous, ``GAP_COUNT`` increments, ``GAP_EXP`` logs the expected count and
``GAP_SEEN`` the beat's X count. A beat with only one valid high is dropped and
``ONEPOL_COUNT`` increments, and the next accepted beat is a gap whatever its
count.

Channelizer
-----------

The channel count M is one of 256, 512, 768, 1,024, 1,536, 2,048, 3,072 and
4,096, with hop D = 3M/4. Samples are numbered from 0 at the first sample
accepted after reset or after a mode change (the mode's sample stream). Hop row
r holds samples rD to rD + D - 1, which is M/4 beats.

Frame m of a mode is computed from the 12M samples from mD on (hop rows m to
m + 15). For branch p (0 to M - 1) the filter output is

   y_p(m) = sat18(round(sum over k = 0..11 of h[kM + p] x[mD + kM + p] / 2^PFB_SHIFT))

for I and Q separately, where ``round`` adds 2^(PFB_SHIFT-1) before an
arithmetic right shift (nothing when the shift is 0), and ``sat18`` clamps to
[-2^17, 2^17 - 1]. A complex sample with either part clamped counts once in
``PFB_SAT_COUNT`` and sets the frame's pfb_sat flag.

The prototype h has 12M taps and is symmetric, h[n] = h[12M - 1 - n], so
software loads only n < 6M. The FFT input of frame m is circularly shifted,

   v_m[n] = y_((n - s) mod M)(m),   s = mD mod M,

and the channel output is the forward transform

   X_m[k] = 2^-S sum over n of v_m[n] exp(-j 2 pi n k / M),

where S is the sum of the shifts of the active FFT stages. Each active stage,
radix-3 and radix-2 alike, rounds half to even (convergent rounding) when it
shifts, and saturates to 18 bits instead of wrapping. A stage that saturates
sets its bit in ``FFT_SAT_FLAGS`` and the frame's fft_sat flag. Samples between
stages are 18 bits, except inside the last pair of radix-2 stages (s = 10 and
11), which are rounded once together. The value between them is held one bit
wider, so the rotation by -j before stage 11 cannot saturate on its own, and
the flag of stage 11 reports a clamped output of the pair. The arithmetic inside the FFT is not bit-exact to a
formula. It is required to stay within -60 dBc of the double-precision result
computed with the same coefficients and shifts.

Stage numbering for the scale register: the radix-3 stage, used for M = 768,
1,536 and 3,072, has a 2-bit shift (0 to 3). Radix-2 stage s (0 to 11) has
span 2^(11-s). For M = 2^n or 3 x 2^n the active radix-2 stages are
s = 12 - n to 11. Scale bits of inactive stages are ignored.

After reset the active mode is size code 0 (M = 256) with every shift and scale
bit 0 and bank 0 of every table active.

Requantizer
-----------

Channel c of either polarization is scaled by its 16-bit unsigned gain g(c),

   out = sat8(round(X x g(c) / 2^(8 + REQ_SHIFT)))

with the same rounding as the filter and ``sat8`` clamping to [-128, 127]. A
complex sample with either part clamped counts once in ``REQ_SAT_COUNT`` and
sets the frame's req_sat flag.

Channel output stream
---------------------

======================  =========  =====  ==============================================
Signal                  Direction  Width  Meaning
======================  =========  =====  ==============================================
``o_chan_tvalid``       output     1      AXI4-Stream valid
``i_chan_tready``       input      1      AXI4-Stream ready
``o_chan_tdata``        output     128    4 channels, lane l in bits [32l+31:32l] as
                                          {Y.Q, Y.I, X.Q, X.I}, X.I lowest, int8
``o_chan_tlast``        output     1      last beat of a frame
``o_chan_tuser``        output     16     see below
======================  =========  =====  ==============================================

A frame is M/4 beats. Beat j carries channels 4j to 4j + 3, channel k being
DFT bin k of the transform above (bin 0 is DC).

========  ========================================================
tuser     Meaning
========  ========================================================
[7:0]     frame number, low 8 bits, on every beat of the frame
[8]       start of frame, on the first beat only
[9]       invalid, on the last beat only
[10]      gap, on the last beat only
[11]      filter saturation, on the last beat only
[12]      FFT saturation, on the last beat only
[13]      requantizer saturation, on the last beat only
[15:14]   zero
========  ========================================================

The frame number counts the frames the filter computes from reset (the first
is 0). It is not reset by a mode change. Frames skipped at a mode change get
no number, and frames dropped at the output keep theirs, so a drop shows as a
missing number.

The output FIFO holds 2,048 beats. At a frame's first beat the frame is
admitted if the FIFO has room for all M/4 beats, and otherwise the whole frame
is dropped and ``FRAME_DROP_COUNT`` increments. The channelizer never waits on
``i_chan_tready``. While a beat is stalled, ``o_chan_tvalid`` stays high and
``o_chan_tdata``, ``o_chan_tlast`` and ``o_chan_tuser`` hold their values.

Gap flag
--------

A gap before sample a of a mode (the count break lies between samples a - 1 and
a) sets the gap flag of every frame m with mD < a < mD + 12M, that is every
frame whose window holds samples from both sides. That is 16 frames, or 15 when
a is a multiple of D.

Mode change
-----------

Software writes the shadow mode registers and then writes 1 to
``CHAN_COMMIT``. The shadow values are captured at the commit. The commit is
checked as described under Channelizer mode commit and, if refused, leaves the
channelizer and every instance unchanged and reports the reason in
``CHAN_STATUS``. An accepted commit takes effect at the end of the hop row in
progress (the next hop boundary of the old mode), or at once if no sample of
the current mode has been accepted yet. The second case is a full mode change,
described at the end of this section.

* The last old frame is the one whose computation ends at the boundary. The
  hop row that has just filled is used by no frame.
* The next sample is sample 0 of the new mode's stream.
* New frames start only at hop boundaries. The first new frame starts at the
  end of new hop k, where k is the first hop at or after hop 3 at which the FFT
  and its reorder buffer have drained the old mode. Its mode frame index is
  m = k - 15.
* That frame and the next 11 carry the invalid flag, exactly 12 frames.
* The selected tables swap: a set ``SWAP_COEF``, ``SWAP_GAIN`` or
  ``SWAP_DELAY`` bit makes that table's shadow bank active and the old active
  bank the new shadow bank.
* Every running search instance restarts (see Restart) in the clock after
  the epoch changes.

The registers show the change in two steps. ``CHAN_STATUS[0]`` falls in the
sixth clock after the last beat of the hop row at which the change takes
effect, and the mode change done interrupt is set.
From then on coefficient data writes go to the new shadow bank. ``CHAN_ACTIVE``
and the epoch in ``CHAN_STATUS[15:8]`` change later, when the first new-mode
frame enters the FFT, so between the two steps ``CHAN_ACTIVE`` still shows the
old mode and banks. The epoch increments by one at every mode change.

A gain or delay data write issued between the two steps is held without a
response until the epoch changes, and then goes to the new shadow bank. You
can therefore write the tables of the next mode as soon as the mode change
done interrupt is set.

Each search stream computes with the delay table that was active when the
stream started. The search instances that were running at the mode change
keep computing their old streams with the old table, which is now the shadow
bank, until their restarts reach the engine up to C/4 + 6 clocks after the
epoch changes. Blocks of an old stream that start in that time use the old
table too, and every block of a new stream uses the new one. A delay data
write is therefore held without a response further, until two clocks after
the last of those restarts reaches the engine. This is at most C/4 + 8 clocks after the epoch
changes (1,032 clocks at C = 4,096), where C is the largest channel count of
the instances that were running. A gain data write is not held after the
epoch changes, because every frame of the old mode has read its gains by
then.

Without a mode change after reset, the first frame is mode frame 0, computed
once hop rows 0 to 15 have filled, and no frame is invalid.

A commit accepted before any sample of the current mode has been accepted is a
full mode change. It takes effect at once, the first frame starts at the end
of new hop 3, and it and the next 11 frames are invalid. A full mode change
right after reset therefore gives frame numbers 0 to 11 to invalid frames, and
mode frame 0 gets frame number 12.

Table load ports
----------------

Each table is written through an address register and a data register. A data
write stores into the shadow bank and increments the address by one.

=============  ============================  ===================================
Table          Address                       Data
=============  ============================  ===================================
coefficients   n, 0 to 6M - 1                h[n], 18-bit two's complement
gains          channel c, 0 to M - 1         g(c), 16-bit unsigned
delays         channel c, 0 to M - 1         u(c) x 2^16, 16-bit unsigned
=============  ============================  ===================================

M is the channel count in ``CHAN_MODE`` when the data is written, so the mode
must be written before its tables. A coefficient data write at an address of
6M or more stores nothing, and the address still increments. A gain or delay
data write at channel M or above stores an entry that no channel of that M
uses. Each address register reads the
address of the next data write and wraps at its width. A data write issued while a mode commit is pending is
held without a response until ``CHAN_STATUS[0]`` falls, and a held coefficient
write then goes to the new shadow bank. Gain and delay data writes are held
further, until the epoch changes, and delay data writes until the engine has
taken the new delay table, as described under Mode change.

Voltage ring
------------

The ring writer stores the requantized stream, every frame including invalid
frames and frames dropped at the output, 16 bytes per beat in stream order,
into the ring window ``[RING_BASE, RING_BASE + NSEG x 2^SEG_LOG2)``. Byte k of
a beat (bits [8k+7:8k], the layout of ``o_chan_tdata``) is stored at the k-th
byte address of the beat's 16 bytes. The window is divided into NSEG physical
segments (2 to 1,024) of 2^SEG_LOG2 bytes (64 KB to 64 MB). Segment P starts at
``RING_BASE + P x 2^SEG_LOG2``. A frame is 4M bytes, a whole number of 1 KB
bursts, so every segment boundary and every frame boundary falls on a 1 KB
boundary.

Segments are filled in time slots numbered 0, 1, 2 and so on from the ring
enable. An enable first clears the 1,024-entry segment table, which takes
1,024 clocks, and ``RING_STATUS[0]`` reads 1 from the enable on. Slot 0 starts
at the first frame start after the clear has finished. Each slot
takes the next unpinned physical segment after the previous slot's segment,
in physical order with wrap. The writer makes that choice one slot ahead, when
the previous slot starts, and a pin set later does not move it. A segment ends
when full, or early at a mode change, after which the new mode's first frame
starts a new slot. The move to the next segment is committed at the end of the
frame that crosses the segment end. Slot 0 uses segment 0.

Each physical segment has a table entry:

================  ============================================================
Field             Meaning
================  ============================================================
seq               slot sequence number
head_frame        number of the frame of the segment's first byte
tail_frame        number of the frame of the segment's last byte
tail_done         the last byte of tail_frame is in this segment
first_frame       number of the first frame that starts in the segment
frame_offset      byte offset in the segment where that frame starts
valid_bytes       bytes written in this slot (2^SEG_LOG2 unless closed early)
epoch             mode epoch (increments at each mode change)
written           the segment holds data of slot seq
dropped           a frame was dropped from the ring inside this slot
pins              one pin bit per instance
================  ============================================================

A segment in which no frame starts (it holds only the tail of a frame and was
closed early by a mode change) has frame_offset equal to valid_bytes and
first_frame 0.

If the memory cannot take ring writes fast enough, whole frames are dropped
from the ring, counted in ``RING_DROP_COUNT``, and the slot is marked dropped.
A frame that cannot be written in full is dropped whole and takes no bytes in
the ring. The write position returns to the frame's start, so bursts of the
frame that were already sent may lie past valid_bytes until later frames
overwrite them.

The writer never writes a segment whose pin mask is not zero. The pin quota
rule (see Admission) keeps at least two segments unpinned, so the writer always
finds a next segment.

Writing 1 to ``RING_CTRL`` enables the ring after these checks. The enable is
refused, ``RING_STATUS[1]`` is set and ``RING_CTRL`` returns to 0 if NSEG is
outside 2 to 1,024, SEG_LOG2 is outside 16 to 26, the window passes the end of
the 40-bit address space, the window overlaps the active window of a running
or faulted instance or a window accepted for its next restart, or the pin
quota sum of Admission exceeds NSEG - 2. An accepted enable clears
``RING_STATUS[1]``, the segment table and every pin, and numbers slots from 0
again. Writing 1 while the ring runs has no effect.

Writing 0 stops the ring. The writer completes the frame in progress and its
bursts, the dump reader completes the packets in progress (see Pins), every pinned
span is released without being dumped further, and ``RING_STATUS[0]`` stays 1
until the writer's buffer is empty, no ring write is outstanding and those
packets have been sent. The ring window stays open for these accesses until
``RING_STATUS[0]`` falls. A window
violation (a refused ring write) or an error response on a ring write or a
dump read is a ring fault. It sets
``RING_STATUS[2]`` and the ring fault interrupt, and stops the ring like a
write of 0 does, while ``RING_CTRL`` still reads 1. The fault bit stays set
until you write 0 to ``RING_CTRL``, after which you can enable the ring again.
A write of 1 while ``RING_STATUS[2]`` is set has no effect.
The instances are not affected by a ring fault, except that their pinned spans
are released.

Search instances
----------------

Four search instances share the detector, the dedispersion engine, the boxcar
stage and the sifter. Each instance integrates the channel power into its own
filterbank, normalizes it, writes it to a ring in its own memory window, and
has the engine search every block of 256 of its samples over its DM grid. Its
peaks are clustered into candidates in its own queue, and its strongest
candidates pin and dump ring segments within its own quota and token bucket.

An instance is configured through its shadow registers and a commit. These
symbols are used below.

=========  ===================  =============  =====================================
Symbol     Field                Range          Meaning
=========  ===================  =============  =====================================
N_DM       ``NDM[11:0]``        1 to 2,048     DM trials, numbered d = 0 to N_DM - 1
DM0        ``DM0[19:0]``                       bottom-band delay of trial 0,
                                               samples x 2^8
DMSTEP     ``DMSTEP[11:0]``     0 to 2,048     delay step between trials,
                                               samples x 2^8
N_t        ``INTEG[8:0]``       1 to 256       frames per instance sample
N_f        ``INTEG[20:16]``     1 to 16        channels summed per instance channel
C                               M / N_f        instance channels
N_sk       ``NORM[5:4]``        code 0 to 2    SK window of 256, 512 or 1,024
                                               instance samples
k_n        ``NORM[3:0]``        0 to 15        normalizer time constant, 2^k_n
                                               instance samples
=========  ===================  =============  =====================================

Instance states
~~~~~~~~~~~~~~~

``STATE[1:0]`` gives the state. After reset every instance is idle.

=========  ====  ===========================================================
State      Code  Meaning
=========  ====  ===========================================================
idle       0     no stream, no engine load, no memory traffic of its own
running    1     the stream is integrated, written to its ring and searched
faulted    2     stopped by a fault, held until software clears it
=========  ====  ===========================================================

============  ===========================  ==========  ============================
From          Event                        To          Effect
============  ===========================  ==========  ============================
idle          commit accepted              running     the stream starts
running       commit accepted              running     see Configuration changes
running       channelizer mode change      running     the stream restarts
running       ``CMD[1]`` stop              idle        the stream stops at once
running       fault                        faulted     see Faults
faulted       ``CMD[2]`` clear fault       idle        fault cause reads 0
============  ===========================  ==========  ============================

A stop written while the instance is idle or faulted, and a clear written while
it is idle or running, are ignored. A ``CMD`` write with more than one bit set
is ignored. A stop ends the stream like a fault does (see Faults), without a
cause or an interrupt.

Commit
~~~~~~

Writing 1 to ``CMD[0]`` captures every shadow register of the instance and
starts the checks. ``STATE[12]`` is set while they run (a few tens of clocks,
the exact number is free). Shadow registers written after the commit was
accepted by the bus belong to the next commit.

* An accepted commit makes the captured configuration active, writes
  ``COMMIT_OK`` to ``STATE[11:8]``, updates ``LOAD``, sets the commit done
  interrupt and, from idle, moves the instance to running.
* A refused commit writes the reason to ``STATE[11:8]`` and sets the commit
  refused interrupt. The active configuration, the state and ``LOAD`` are
  unchanged.

``STATE[11:8]`` shows the result decided last. A commit refused with
``COMMIT_BUSY`` because an earlier one is pending is decided at its write, so
once the earlier commit is decided, ``STATE[11:8]`` shows that commit's result.

Commits are checked one at a time, channelizer mode commits and ring enables
included, in the order in which the bus accepted their writes. Each is checked against the
state left by the commits before it. A commit waits with ``STATE[12]`` set
until the one before it is decided.

The checks cover every configuration that can be in force. An accepted commit
whose restart waits for the block boundary (see Restart) counts from its
acceptance, so until that restart the checks of other commits, ring enables
and mode commits see both the old and the new window and N_f of the instance.

The checks run in the order of this table, and the first one that fails is
reported. The codes are those of ``cor_commit_e``.

====  =========================  ===============================================
Code  Reason                     Refused when
====  =========================  ===============================================
9     ``COMMIT_BUSY``            an earlier commit of this instance is still
                                 pending, or the instance is faulted
1     ``COMMIT_RANGE``           N_DM, N_t or N_f is outside its range, or the
                                 N_sk code is 3
3     ``COMMIT_DELAY``           DM0 + (N_DM - 1) DMSTEP is 4,096 x 2^8 or more
4     ``COMMIT_STEP``            DMSTEP is above 8 x 2^8 (a step of 8 samples)
5     ``COMMIT_NF``              N_f does not divide M
11    ``COMMIT_PLAN``            a tree instance's plan channel count does not
                                 suit M (see Tree dedispersion)
6     ``COMMIT_WINDOW_SIZE``     the window base is not a multiple of 4 KB, the
                                 window passes the end of the 40-bit address
                                 space, or its size is below
                                 C x 16,384 + N_DM x 320 bytes
7     ``COMMIT_WINDOW_OVERLAP``  the window overlaps the active window of
                                 another running or faulted instance, or a
                                 window accepted for its next restart, or the
                                 ring window while the ring is enabled
8     ``COMMIT_QUOTA``           the pin quota sum exceeds NSEG - 2
2     ``COMMIT_LOAD``            the load sum exceeds ``LOAD_LIMIT``
10    ``COMMIT_FETCH``           reserved, never reported
====  =========================  ===============================================

In these checks M is the channel count that ``CHAN_ACTIVE`` shows, 256 after
reset. From the acceptance of a mode commit until ``CHAN_ACTIVE`` shows its
mode, the committed values may take effect at either channel count, so N_f
must divide both and the window size must suffice at both. For example, while a change from
1,024 to 768 channels is pending, an N_f of 3 is refused with ``COMMIT_NF``.
``CHAN_ACTIVE`` changes when the first frame of the new mode starts, also after
a mode commit before the first sample, so with a 768, 1,536 or 3,072-channel
mode an N_f of 3, 6 or 12 is accepted only once ``CHAN_ACTIVE`` shows that
mode.

Admission
~~~~~~~~~

The engine is shared by load. An instance's load is its share of the engine's
clocks, scaled so that the whole engine is 2^24. It charges every 32-channel
block of every job the larger of its compute clocks (128 per trial, for 32
channels and 4 rows) and a bound on its window fetch clocks (9 per row tile,
for 8 beats per tile at 0.96 beats per clock). A job that fetches longer than
it computes would otherwise overload an admitted engine.

The window of a job's first channel block loads while the job before it
computes its last channel block, which can take as little as 64 clocks (16
channels of one trial). Each job therefore also pays E_j, the smaller of the
compute and fetch clocks of a 32-channel block of the job less those 64. It
pays E_j x M/256 engine clocks, its cost at M = 256, so that the load does not
depend on M and a mode change never moves an admitted sum.

   D_max = ceil((DM0 + (N_DM - 1) DMSTEP) / 2^8)

   T = ceil((D_max + 256) / 16) + 1

   W = sum over the block's jobs j of max(128 g_j, 9 T)

   E = sum over the block's jobs j of max(0, min(128 g_j, 9 T) - 64)

   load = ceil(2^10 x (8 W + N_f x E) / (N_f x N_t))

The block's N_DM trials form J = ceil(N_DM / 64) jobs of nearly equal size.
The first (N_DM mod J) jobs have ceil(N_DM / J) trials and the others
floor(N_DM / J), so 65 trials make jobs of 33 and 32. A block of the instance
lasts 64 N_t M clocks, and the engine is charged W x C/32 + E x M/256 clocks
for it, so its share is W / (2^11 N_f N_t) + E / (2^14 N_t), and the load is
that share times 2^24. When compute dominates, the load is ceil(2^10 (2^10
N_DM + N_f E) / (N_f N_t)), a little above 2^20 N_DM / (N_f N_t).

The commit is refused with ``COMMIT_LOAD`` if the sum of the loads of the
running instances, with the committing instance's new load in place of its
old one, exceeds ``LOAD_LIMIT`` = floor(14.4 x 2^20) = 15,099,494, which is 90%
of the engine. Idle and faulted instances count 0.

==========================================  ======  ====  ========  =====  ==========
Configuration                               D_max   T     W         E      load
==========================================  ======  ====  ========  =====  ==========
N_DM 65, DM0 0, DMSTEP 256, N_f 1, N_t 16   64      21    8,320     250    4,275,840
N_DM 14, DM0 0, DMSTEP 2,048, N_f 1, N_t 1  104     24    1,792     152    14,835,712
N_DM 1, DM0 1,048,320, N_f 1, N_t 1         4,095   273   2,457     64     20,193,280
N_DM 1, DM0 1,048,320, N_f 1, N_t 2         4,095   273   2,457     64     10,096,640
==========================================  ======  ====  ========  =====  ==========

The third configuration is refused on its own, because its window fetch alone
exceeds the limit.

The pin quota sum counts, for every instance, the larger of its quota and the
segments it holds pinned now. The quota is the new ``PIN_QUOTA`` for the
committing instance, the active quota for every other running or faulted
instance, and 0 for an idle instance. NSEG is the value in ``RING_SEG``, and
NSEG - 2 is taken as 0 when NSEG is below 2. Counting pinned segments keeps a
quota cut from freeing segments that a dump still holds.

Channelizer mode commit
~~~~~~~~~~~~~~~~~~~~~~~

A write of 1 to ``CHAN_COMMIT`` is checked in this order, and the first
failing check is reported in ``CHAN_STATUS[7:4]``, with ``CHAN_STATUS[1]`` set
and the mode commit refused interrupt.

====  =========================  ===============================================
Code  Reason                     Refused when
====  =========================  ===============================================
9     ``COMMIT_BUSY``            an earlier mode commit is still pending, or
                                 ``CHAN_ACTIVE`` does not yet show its mode
5     ``COMMIT_NF``              the N_f of a running instance, active or
                                 accepted for its next restart, does not divide
                                 the new M
11    ``COMMIT_PLAN``            a running tree instance, active or accepted
                                 for its next restart, would get a channel
                                 count other than its plan's (see Tree
                                 dedispersion)
6     ``COMMIT_WINDOW_SIZE``     the window of a running instance, active or
                                 accepted for its next restart, is below
                                 (M / N_f) x 16,384 + N_DM x 320 bytes at the
                                 new M, with the N_f and N_DM that go with it
====  =========================  ===============================================

An accepted mode commit clears ``CHAN_STATUS[1]`` and sets
``CHAN_STATUS[0]`` until the change takes effect. The next mode commit is
accepted only once the epoch has changed as well, when ``CHAN_ACTIVE`` shows
the new mode, so that admission never has more than two channel counts to
check against. Mode commits are decided in
bus order, and ``CHAN_STATUS[1]`` and ``CHAN_STATUS[7:4]`` show the last one
decided. A second commit refused with ``COMMIT_BUSY`` while the first is still
being checked therefore leaves the busy result in ``CHAN_STATUS``. The loads of the instances do
not depend on M, so a mode commit leaves them unchanged.

Configuration changes
~~~~~~~~~~~~~~~~~~~~~

An accepted commit of a running instance takes effect field by field. A
DM-grid change is a commit that changes N_DM, DM0 or DMSTEP. A commit that
writes the same values keeps the boxcar history and the warm-up.

==============================================  ================================
Fields                                          Take effect
==============================================  ================================
N_t, N_f, N_sk code, window base and size       at the stream's next block
                                                boundary, by a restart
N_DM, DM0, DMSTEP                               from the next block the engine
                                                starts, with the boxcar history
                                                cleared and a new warm-up
k_n                                             at the stream's next block
                                                boundary
SK bounds                                       from the next SK window
SK enable, zero-DM                              at the stream's next restart
thresholds, boxcar shift, warm-up count,        from the next block the engine
sifter tolerances and block quota               starts
pin quota, token bucket, dump span              at once
==============================================  ================================

Every job of one block uses one configuration. The engine starts a block when
it grants the block's first job, and it takes that configuration from the
active configuration when it prepares the block, before the grant. A commit
that becomes active after the block is prepared and before its first grant
makes the engine prepare the block again with the new configuration, unless
it becomes active in the clock of the grant itself, in which case the block
keeps the configuration it was prepared with. The boxcar stage and the sifter
take the DM grid, the thresholds, the boxcar shift, the warm-up count, the
tolerances, the block quota and the dump threshold from the engine with the
block start, so they search the whole block with exactly the configuration its
jobs ran with, however late its rows are drained. A block that the engine has
started before the commit therefore finishes with the configuration it started
with.

Restart
~~~~~~~

An instance's stream restarts when it starts from idle, when an accepted
commit changes a field marked restart above, and at every channelizer mode
change. A commit restart happens at the stream's next block boundary, after
the last sample of the block in progress has been written to the ring. A
stream that has no sample yet restarts at once. Until
then the old stream keeps its N_t, N_f, N_sk code and window, while the other
fields of the commit take effect as listed above. A stop, a fault or a mode
change before that boundary ends the wait, and the new values apply at once.
A mode change restarts the stream at the mode change, and the old stream ends
with the last old-mode frame. Its last whole sample leaves the detector in full
before the restart reaches the normalizer and the units after it. A commit that changes no restart field leaves
the stream running.

1. Blocks of the old stream that the engine has not started are dropped, and
   so are its jobs whose drain to the boxcar stage has not started. A job that
   is still fetching issues no further reads, and the reads it has already
   issued complete. A job whose drain has started runs to its end, and its
   rows reach the boxcar stage marked stale. A stale row makes no peak,
   candidate or trigger and writes back no record. A row that the boxcar stage
   takes in the clock of the restart counts as stale.
2. The rows that the boxcar stage took before the restart are searched in
   full, and their peaks reach the sifter. A record whose write-back has not
   started by the restart is not written. A block whose last row was taken
   before the restart is closed at its end, and its candidates go to the
   queue and the ring as usual. The open clusters of a block that the restart
   cut are dropped once the last peak of the old stream has reached the
   sifter, and they are not counted.
3. The new stream starts at frame F0, the first frame start that reaches the
   detector after the restart. ``START_FRAME`` reads F0. After a commit
   restart, the frames that reach the detector while the old block's last
   tile is written to the ring belong to neither stream, so F0 lies a few
   frames past the old stream's block boundary. Instance samples are
   numbered t = 0, 1, 2 and so on from F0. At a mode change the detector
   passes the restart on only after the old stream's last whole sample has
   left it, which takes C/4 clocks and 5 more after the last old-mode frame,
   and F0 is the first frame start after that. This is the first frame of the
   new mode unless the old stream's sample is still being passed on when that
   frame arrives.
4. Every row tile whose 16 samples of the old stream all reached the
   normalizer before the restart is written to the ring in full, at its
   old-stream address, once every read of the old stream's jobs has
   completed. A row tile that the old stream left incomplete is not written,
   and none is written when the restart changes the instance's window. The
   new stream writes its ring only after those reads and those tiles, and
   the reads took at most about 110 clocks in the runs measured. The old
   stream's tiles go out while the new stream fills its first row tile,
   which takes 16 of its samples. If that tile is complete first, the old
   stream's tiles that remain are dropped, and one being written is cut
   after its current burst, whose later beats may then hold samples of the
   new stream. Its normalizer starts again at t = 0 as
   described under Normalizer, its SK windows and boxcar history start from
   zero, and peaks are suppressed for the warm-up count of blocks.
5. Queued candidates, counters, the pinned span and the token bucket are kept.

Faults
~~~~~~

==  ==================  ==========================================================
#   Cause               Raised when
==  ==================  ==========================================================
1   ``FAULT_WINDOW``    a burst of the instance (filterbank write, window fetch,
                        record read or write-back) is not wholly inside its
                        window. The burst is not issued.
2   ``FAULT_AXI_RESP``  a transaction of the instance gets SLVERR or DECERR
3   ``FAULT_OVERRUN``   the normalizer would overwrite a sample of the oldest
                        block whose window reads have not completed
4   ``FAULT_PLAN``      a tree instance's plan breaks a rule of Plan faults
                        (see Tree dedispersion)
==  ==================  ==========================================================

A fault moves a running instance to faulted and sets ``STATE[6:4]`` to the
cause (the first one if several arrive) and the fault interrupt. Causes that
arrive in the same clock are ranked overrun, then window, then error
response, then plan, and ``TREE_FAULT`` changes only when the plan cause is
recorded. An overrun reaches the fault register one clock after the normalizer
refuses the write, so a window or error-response fault of the same instance in
the clock of the refused write is recorded as the cause instead. The cause is taken from the instance's own transactions, so a fault
of another instance in that clock never changes it. The stream
and its pending jobs stop at once, and the job in progress is discarded as at
a restart, its drained rows marked stale. Complete row tiles whose ring write
has not started are dropped, unlike at a restart. Transactions already issued complete, and their data is discarded.
Queued candidates stay readable, and a pinned span is still dumped. The other
instances, the channelizer and the ring are not affected.

Sample t is stored in ring tile row floor(t / 16) mod 1,024, so an overrun is
raised when the normalizer is about to write sample t with
t >= o + 16,384, where o is the oldest sample that the engine still needs:
o = 256 b, where b is the oldest block of the stream whose window reads have
not completed, and for a tree instance o = 256 b - 768 (see Tree
dedispersion).

Search arithmetic
-----------------

Detector and integrator
~~~~~~~~~~~~~~~~~~~~~~~

The detector forms the power of channel k of frame f from the 18-bit FFT
outputs X and Y, before the requantizer gain. The exact power is::

   E_k(f) = |X_k(f)|^2 + |Y_k(f)|^2

Each of its four squares (of X.I, X.Q, Y.I and Y.Q) comes from a truncated
partial-product array that keeps columns 8 to 35 and counts column 7 twice.
Each square is that of the magnitude of a, from the folded array with bit a_i
at column 2i and each pair a_i a_j (i < j) at column i + j + 1, with no
correction constant. A truncated square differs from the exact square by
-233 to +199, so the sum Q_k(f) of the four differs from E_k(f) by less than 932. The power is

   P_k(f) = floor(Q_k(f) / 2^12),

which is at most 2^24 and lies within one LSB of floor(E_k(f) / 2^12).
Instance sample t of instance channel c is

   I_c(t) = min(2^32 - 1, sum over j = 0..N_t - 1 and i = 0..N_f - 1 of P_(c N_f + i)(F0 + t N_t + j)).

The sum is accumulated frame by frame in 32 bits and saturates. Because every
P is non-negative, this gives the value above whatever the order.

Frames are counted here in the filter's frame numbering, which has no hole
inside one stream because every stream restarts at a mode change. An instance
sample whose N_t frames include a frame flagged invalid or gap is excised. The
flags are known at each frame's last beat. All of its C channels are written
to the ring as 0, its statistics are not updated, and ``EXCISED_COUNT``
increments once.

Sample t is passed on once the last beat of its last frame has been taken,
because the flags of all its frames are known then. Its C/4 power beats, each
of 4 adjacent channels in channel order, leave the detector within C/4 + 8
clocks of that beat, whether or not more frames arrive.

When a stream ends, the samples that have not left the detector are handled as
follows.

=================================  ============================  ================
Stream end                         Sample whose N_t frames are   Sample in
                                   complete                      progress
=================================  ============================  ================
mode change, at the first frame    passed on in full, with its   dropped
of the new epoch                   flags
stop, fault or restart             passed on if its last beat    dropped
                                   left before the end, the
                                   beats still due are dropped
=================================  ============================  ================

A dropped sample is not counted in ``EXCISED_COUNT``. At the top level a mode
change also restarts every running instance. The detector holds that restart
until the last whole old-mode sample has gone out in full, so the restart does
not cut it (see Restart).

Cross products for full Stokes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The detector also forms the polarization terms of channel k of frame f from
the same 18-bit X and Y. These terms feed full-Stokes detection, whose output
port is not yet part of the block, so nothing here is seen at the ports. The
exact values, in the IEEE/IAU form for linear feeds, are::

   Q = |X|^2 - |Y|^2

   U = 2 Re(X* Y) = 2 (X.I Y.I + X.Q Y.Q)

   V = 2 Im(X* Y) = 2 (X.I Y.Q - X.Q Y.I).

Each of the four products comes from a truncated signed 18 x 18 array of the
Baugh-Wooley form, with no Booth recoding. For operands a and b with bits a_i
and b_j, the full array holds a_i b_j at column i + j for i, j < 17, the
complements of a_17 b_j and a_i b_17 at columns 17 + j and 17 + i, a_17 b_17
at column 34, and the constant 2^18 + 2^35, all taken modulo 2^36. The
truncated array keeps columns 7 to 35, adds every bit of column 6 into column
7 (column 6 counts twice), drops columns 0 to 5, and adds the correction
constant -32, which centres the error. This is variable-correction
truncation, as in the thesis chapter "Opérateurs matériels pour l'évaluation
de fonctions multiples", section 1.5.2. Columns 0 to 6 hold only a_i b_j with
i and j below 7, so the truncated product is

   T(a, b) = a b + e(a mod 2^7, b mod 2^7)

   e(a, b) = 2^6 (sum over i + j = 6 of a_i b_j) - (sum over i + j < 6 of a_i b_j 2^(i+j)) - 32,

read as a 36-bit two's complement value, which it never overflows. Note that
T(a, b) = T(b, a) and that T(0, b) = -32.

=========================  ==========================================
Quantity                   Value
=========================  ==========================================
error e, every operand     -167 to +167, both reached
mean of e                  -1/4 when the low 7 bits are uniform
range of T                 -2^34 + 2^17 - 32 to 2^34 - 32
T(-2^17, -2^17)            2^34 - 32
T(-2^17, 2^17 - 1)         -2^34 + 2^17 - 32
=========================  ==========================================

The terms are scaled to the power LSB (2^12 product units) with

   r_n(s) = sign(s) x floor((abs(s) + 2^(n-1)) / 2^n),

which rounds to nearest with ties away from zero. It equals
floor((s + 2^(n-1) - b) / 2^n), where b is 1 for negative s and 0 otherwise,
so a carry-in and an arithmetic shift implement it. With A_X the sum of the
truncated squares of X.I and X.Q, and A_Y that of Y.I and Y.Q, so that
Q_k(f) = A_X + A_Y, the terms are

   Pq_k(f) = r_12(A_X - A_Y)

   Pu_k(f) = r_11(T(X.I, Y.I) + T(X.Q, Y.Q))

   Pv_k(f) = r_11(T(X.I, Y.Q) - T(X.Q, Y.I)).

The sum in Pu is 64 modulo 128, so it never lies half way. Pv and Pq do, and
because of the rounding away from zero both change sign exactly when X and Y
are exchanged. Unpolarized noise therefore gives them zero mean. Pu's mean
for Gaussian noise stays below 2^-10 LSB (checked exactly at 16 and 64 LSBs
rms), where truncation instead of rounding would bias each term by half an
LSB.

The errors below are taken before the scaling, against the exact 2U, 2V and
Q in product units. The budget is a quarter of the power LSB (1,024 product
units). The two products of a term share no operand, so each error range is
reached. The last column gives the largest difference, in LSBs, between a
term and the exact value divided by 2^12.

======  =====================  ==========================  =================
Term    Error before scaling   Range (power LSBs)          From exact / 2^12
======  =====================  ==========================  =================
Pu      -668 to +668           -2^24 + 128 to 2^24         2,588 / 4,096
Pv      -668 to +668           -2^24 + 64 to 2^24 - 64     2,716 / 4,096
Pq      -864 to +864           -2^23 to 2^23               2,912 / 4,096
======  =====================  ==========================  =================

Keeping one column fewer (columns 8 to 35, column 7 counted twice) would make
a product's error span 754 whatever the constant, and that of Pv twice as
much, past the budget. The model test ``test_stokes`` reproduces the error
ranges from all 2^14 pairs of low operand bits and the term ranges from the
product extremes.

With the channelizer's forward transform, a tone in channel k below M/2
whose y input lags its x input by a quarter period gives Pv = -P, and the
same in channel M - k gives Pv = +P. In every channel, y = -j x gives
negative V. A receiver whose mixing keeps the spectrum upright turns a field
that is right-handed in the IEEE sense (x north, y east, turning from x
toward y) into y = -j x, so positive V follows the IEEE/IAU convention only
when the mixing inverts the spectrum. Otherwise you must negate V in
software.

Normalizer
~~~~~~~~~~

For every instance channel c the normalizer keeps a mean m with 8 fraction
bits, a variance v and a valid bit. For instance sample t, with x = I_c(t),
k = k_n and arithmetic right shifts,

   d = x - (m >> 8).

The channel is live at sample t when t is not 0 and its valid bit is set. The
normalized sample u_c(t) is 0 when the sample is excised, when t < 2^k, when
the channel is not live, or when v = 0. Otherwise it is

   e = floor(msb(v) / 2)

   i = floor(2^6 v / 4^e)

   R = round(2^16 / sqrt((i + 0.5) / 64))

   u_c(t) = sat8(sign(d) x floor((abs(d) R + 2^(11+e)) / 2^(12+e))),

where msb(v) is the position of the highest set bit of v, so i lies in 64 to
255. The output approximates 16 d / sqrt(v) (``NORM_SCALE`` = 16), rounded
away from zero at a half and saturated to [-128, 127]. R is read from a table of
192 entries, one per i. Against the exact 2^(16+e) / sqrt(v) its relative
error is at most 2^-8, because i keeps only 8 bits of v.

After the output is formed, the state is updated, but only when the sample is
not excised. A live channel updates with the d above,

   m = m + (((x << 8) - m) >> k)

   v = v + ((d^2 - v) >> k),

and the output uses the old v. A channel that is not live takes m = x << 8,
v = 0 and sets its valid bit. An excised sample at t = 0 clears the valid bit
instead. The k used for sample t is the k_n in force at the last sample t' <= t
with t' mod 256 = 0, so a new k_n takes effect at a block boundary.

The sample s_c(t) written to the ring is u_c(t) while zero-DM is disabled.
With zero-DM enabled, the mean over the C channels of each instance sample,
rounded half away from zero, is subtracted from every channel of the sample:

   S(t) = sum over c = 0..C - 1 of u_c(t)

   Z(t) = sign(S(t)) x floor((2 abs(S(t)) + C) / (2 C))

   s_c(t) = sat8(u_c(t) - Z(t)).

An excised sample has S(t) = 0, so it is still written as 0.

Spectral kurtosis (SK) tests each channel over windows of N_sk instance
samples. Window w holds the samples t = w N_sk to (w + 1) N_sk - 1 of the
stream, so windows are aligned to t = 0. At the window's first sample
t0 = w N_sk every channel fixes a shift

   r = max(0, msb(y) - 11),

where y = m >> 8, with m the mean before its update at t0, when the channel is
live at t0. Otherwise y = I_c(t0) when sample t0 is not excised, and y = 0
when it is, with msb(0) taken as 0. Every sample of the window that is not
excised counts, whether or not the channel is live, with the 16-bit value

   x = min(2^16 - 1, I_c(t) >> r).

Excised samples are skipped. Over the counted samples of the window

   n = number of samples counted

   S1 = sum of x

   S2 = sum of x^2.

The shift keeps a channel's mean near 2^11, so S1 fits in 26 bits and S2 in
42 bits, and a sample is clipped only above 16 times the mean.

A window closes at its last sample. Its estimator is the generalized one,

   SK = ((n N d + 1) / (n - 1)) (n S2 / S1^2 - 1),

with N d = 2 N_t N_f for Stokes I summed from two polarizations, so SK is near
1 for Gaussian noise. ``SK_LOW`` and ``SK_HIGH`` are unsigned with 12 fraction
bits (1.0 is 0x1000). The test is made exactly in integers, without a divide:

   A = n S2 - S1^2

   P = n N d + 1

   low = (2^12 A P < SK_LOW (n - 1) S1^2)

   high = (2^12 A P > SK_HIGH (n - 1) S1^2).

A is never negative. The window is flagged for channel c when SK is enabled
and low or high holds. When n < 2 or S1 = 0 both sides are 0, so the window
is not flagged. The bounds of window w are those in force at its first
sample t0. Both bounds are 0 after reset, which flags every window with A > 0,
so you must set them before you enable SK.

The flag memory holds one bit per channel for the last 64 windows, and the
flags of window w replace those of window w - 64. The engine reads every
sample of a flagged window as 0 (see Dedispersion). ``SK_FLAG_COUNT``
increments once for every flagged window of every channel. While SK is
disabled no window is flagged and nothing is counted.

While SK is enabled, a sample counts as held by the ring for block readiness
only once the flags of its window are stored for all C channels. The channels
of a window are tested one after another, so its flags are complete within
about 9 C clocks after its last sample has been normalized. A window that the
stream ends before its last sample never closes.

The SK enable, the N_sk code and the zero-DM enable are taken at the start of
each stream (t = 0). A commit that changes the SK enable or the zero-DM enable
of a running instance therefore takes effect at its next restart. To apply it
at once, stop the instance and start it again.

The normalizer ignores the response to its ring writes. An error response on
one of them faults the instance through the memory port (see Faults).

Filterbank ring and records
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The instance's window starts with its filterbank ring, which holds 16,384
samples of every channel, and continues with one boxcar record per DM trial.
B is the window base and the beat is 64 bytes.

=================  =========================================  ==================
Region             Byte address                               Size
=================  =========================================  ==================
ring row tile r    B + 16 C r, r = floor(t / 16) mod 1,024    16 C bytes,
                                                              C/4 beats
ring beat q of     B + 16 C r + 64 q                          64 bytes,
tile r                                                        channels 4q to
                                                              4q + 3
sample s_c(t)      B + 16 C r + 64 floor(c / 4)               1 byte
                   + 16 (c mod 4) + (t mod 16)
record of trial d  B + 16,384 C + 320 d                       5 beats
=================  =========================================  ==================

A beat therefore holds 16 consecutive samples of each of 4 adjacent channels,
channel by channel. The first four beats of a record hold the trial's last
128 scaled samples y_d, oldest first, as 16-bit two's complement values. The
fifth beat holds the trial's running statistics. A record that crosses a 4 KB
boundary is moved as two bursts, in either order.

==========  ===============================================================
Bits        Statistics beat field
==========  ===============================================================
[31:0]      mean m_d, 8 fraction bits
[87:32]     variance V_d, 16 fraction bits
[103:88]    reciprocal square root table entry for V_d
[109:104]   exponent of the reciprocal square root
==========  ===============================================================

Dedispersion
~~~~~~~~~~~~

The delay of trial d in instance channel c is, exactly,

   B(d) = DM0 + d DMSTEP

   Delta(d, c) = floor((B(d) x U(c N_f + floor(N_f / 2)) + 2^23) / 2^24)

where U is the 16-bit entry for that channelizer channel of the delay table
that was active when the instance's stream started, so u = U / 2^16. Delta
lies in 0 to 4,096 and never exceeds D_max. It reaches 4,096 when B(d) x U
is at least 2^36 - 2^23, for example for B(d) >= 1,048,464 with U = 65,535,
and a delay of 4,096 must be handled like any other. The dedispersed series of trial d is the 20-bit sum

   x_d(t) = sum over c = 0..C - 1 of s_c(t + Delta(d, c)),

with s read as 0 where its SK window is flagged. It is exact, so you can check
it from the ring contents. Block b holds t = 256 b to 256 b + 255. It is ready
when the ring holds every sample through 256 b + 255 + D_max and the SK windows
covering them are closed. After a restart only the new stream's samples count,
so the engine starts no block of the new stream until the normalizer has
restarted the instance's ring, some clocks after the restart. The engine
searches a ready block in ceil(N_DM / 64) jobs of consecutive trials, in DM
order, and the blocks of one instance in order. Rows reach the boxcar stage
trial by trial in DM order, and each trial's rows in time order.

The accumulators are split by row parity into single-port halves. Their row
parity follows a free-running clock phase, so after a window fetch stall the
accumulation resumes only after an even number of stall clocks, and no half is
ever read and written in one clock.

Scheduler
~~~~~~~~~

The engine computes one job at a time. It decides the next job as soon as the
current job has issued the reads of its last channel block, so the next job's
first window loads while the current job computes. In the clock after an
instance's active configuration changes, the engine decides no job. The engine serves the
running instances by deficit round-robin on credits.

* Every running instance has a signed credit in engine clocks, which is 0 when
  its stream starts or restarts. It gains ``LOAD`` x 2^-24 engine clocks per
  clock and pays (C / 32) x max(128 g, 9 T) + (M / 256) x max(0, min(128 g,
  9 T) - 64) for every granted job of g trials, the job's terms of W and E in
  Admission. C / 32 counts the job's channel blocks, and a last block of 16
  channels counts one half. Over a block period an instance therefore earns
  what its block's jobs pay, rounded up.
* An instance with no ready job holds its credit at or below zero, so it saves
  no credit while it waits for its data.
* Every credit is held between minus and plus 2^20 engine clocks, the
  compute of the largest job. A job of 64 trials at C = 4,096 with a large
  D_max pays up to 38,288 clocks more, and that part of its debt is dropped.
* At each job decision the last granted instance is placed last in the
  round-robin order. The grant goes to the first instance in that order with
  a ready job and a credit that is not negative, and failing that to the
  ready instance with the highest credit (the first in that order on a tie).
  The last granted instance therefore takes another job at once only when no
  other ready instance has a credit that is not negative.

An instance that has a ready job and a credit that is not negative is granted
before any other instance is granted twice.

Tree jobs keep this bound. A tree job's overrun (see Sharing the engine under
Tree dedispersion) is paid by its own instance only, just after the job ends,
and the scheduler grants that instance nothing in the clock of the payment.
That clock does not end the instance's wait, so an instance that waits with a
ready job and a credit that is not negative sees at most three grants to other
instances, at most one to each, before its own grant. Only a payment that takes
its credit below zero ends the wait, and the instance then waits like any
other instance with a negative credit. Because a tree job is stopped at
4 max(N, K_block) clocks, its overrun is at most 4 max(N, K_block) - N engine
clocks, which is 41,472 for the longest tree job.

The ring of 16,384 samples leaves every block (16,384 - 4,096 - 256 - N_sk) /
256, at least 43, block periods of slack between the time it is ready and the
time its tiles would be overwritten. Under this scheduler the longest time
from ready to finished found for an admitted block is 18.5 of its block
periods, so the ring keeps more than twice the slack that is used. The figure
is measured by the ``sched_mix`` test, which runs the scheduler model over
4,000 random admitted mixes of one to four instances at every channel count,
with loads of 60% to 100% of the admission limit. The longest waits come from
a fast instance of one to three trials behind three instances whose jobs are
the longest possible, and no mix overran its ring.

Boxcar and threshold
~~~~~~~~~~~~~~~~~~~~

Each row of 64 samples of trial d has the trial's running mean m_d subtracted
and is scaled to 16 bits,

   y_d(t) = sat16((256 x_d(t) - m_d + 2^(BOX_SHIFT+7)) >> (BOX_SHIFT + 8)),

with ``BOX_SHIFT`` from ``BOXCAR[4:0]`` and m_d the trial's running mean with
8 fraction bits, so y_d is (x_d - m_d / 256) / 2^BOX_SHIFT rounded. In a
trial's first block after a restart or a DM-grid change, y_d is formed with
m_d = 0. With the
trial's previous 127 values prepended (zero at a stream start or DM-grid
change), the boxcar sums

   A_w(t) = sum over i = 0..w - 1 of y_d(t - i),   w = 1, 2, 4, ..., 128,

are formed at every sample t of the row. For each width the row's largest
A_w(t) gives

   S/N_w = A_w(t) x 2^BOX_SHIFT / (sigma_d sqrt(w)),

where sigma_d^2 = V_d / 2^16 and V_d is the trial's running variance of x_d
with 16 fraction bits. The width with the largest S/N_w gives the row's peak
(t, d, w, S/N) if S/N reaches the threshold ``THRESH[15:0]`` and is above 0.
Ties go to the smaller width and then to the earlier sample. A row therefore
gives at most one peak. No peak is made in the first ``BOXCAR[11:8]`` blocks
after a restart or a DM-grid change.

The statistics of every trial are updated once per block. S1 and S2 are the
sums of x_d and x_d^2 over the block's 256 samples, and vb is the block's
variance with 16 fraction bits. The shifts are arithmetic (floor) shifts, and
the time constant is 8 blocks.

   vb = 256 S2 - S1^2

   block n < max(W, 1) after a restart or a DM-grid change:  m_d = S1,  V_d = vb

   every later block:  m_d = m_d + ((S1 - m_d) >> 3),  V_d = V_d + ((vb - V_d) >> 3)

Here n counts the blocks of the trial from 0 at the restart or DM-grid change,
and W is the warm-up count ``BOXCAR[11:8]``. Every warm-up block seeds the
statistics again, so the first searched block is scaled by the last warm-up
block alone and never by the blank samples at the start of a stream. Set W so
that the warm-up covers the normalizer's 2^k_n blank samples and the excised
start samples, which is ceil(2^k_n / 256) + 1 blocks or more.

The factor w^-1/2 is a shift when log2 w is even, and otherwise a shift of
2^-1/2 taken as the borrow-save constant
2^0 - 2^-2 - 2^-4 + 2^-6 + 2^-8 + 2^-14 + 2^-16. The factor
1 / sigma_d comes from a 256-entry reciprocal square root table of V_d with a
relative error below 2^-8. S/N is unsigned with 8 fraction bits and saturates
at all ones. The detector and the S/N scaling are not bit-exact. The S/N
reported for a pulse must not fall more than 5% below the value that these
formulas give in floating point on the same input, and not more than 1% above
it. The reciprocal square root table gives the value at the lower end of
each variance interval, so it reads up to 0.4% high.

The threshold, the boxcar shift, the warm-up count and the DM grid of a block
are those in force when the engine started it (see Configuration changes). A
block counts in ``BLOCK_COUNT`` when its last drained row is accepted by the
boxcar stage.

The boxcar stage reads each trial's record before the trial's first row is
drained, in the order in which the engine started the blocks and in trial
order within a block, up to eight records ahead. A record that was read for a
trial the drain does not reach next is dropped and read again when its trial
comes, so the same record can be read more than once per block. Every read of
a record still waits for the write response of its previous write-back.

Pulse S/N and DM grid
~~~~~~~~~~~~~~~~~~~~~

The S/N of a dispersed pulse is stated in the channelized power, before any
search. Let R_k(f) be the rise that the pulse alone gives to the mean of
\|X_k(f)\|^2 + \|Y_k(f)\|^2 in channel k of frame f, and let f_k be the first
frame of the pulse in channel k. A pulse of w frames has

   S = (sum over k = 0..M - 1 and f = f_k..f_k + w - 1 of R_k(f)) / (sigma_I sqrt(w M)),

where sigma_I is the standard deviation of one channel's Stokes I in noise
alone, its mean divided by sqrt(2) for Gaussian noise. S is the S/N of a
matched filter at the pulse's exact DM and width over independent cells, and
a pulse injected at S/N 10 has S = 10. Power that the filter bank spreads
outside the frames f_k to f_k + w - 1 does not count. A burst that lasts one
hop keeps only about 0.55 of a steady tone's power in its own frame, because
the prototype's main lobe is longer than a hop, so its S is well below what
its energy suggests. Everything after the channelizer is a search loss and is
included in the S/N that a candidate reports: the DM grid, the rounding of
Delta(d, c), the sums over N_f channels and N_t frames, the normalizer and the
boxcar widths.

A pulse is found best by the trial whose delays match its arrival in every
channel. Choose the grid so that one trial moves the bottom of the band by
about the pulse's width in instance samples. A neighbouring trial then loses a
clear part of the S/N, while the nearest trial loses little. Pulses wider than
the largest step of 8 samples are searched with a longer integration. An
instance for pulses of w frames uses

   N_t = max(1, w / 8),   DMSTEP = (w / N_t) x 2^8,

and a survey that looks for several widths runs one instance for each.

============  ====  ========  ==========================
Width         N_t   DMSTEP    Step at the band bottom
============  ====  ========  ==========================
1 frame       1     256       1 sample
2 frames      1     512       2 samples
4 frames      1     1,024     4 samples
8 frames      1     2,048     8 samples
16 frames     2     2,048     8 samples of 2 frames
32 frames     4     2,048     8 samples of 4 frames
64 frames     8     2,048     8 samples of 8 frames
128 frames    16    2,048     8 samples of 16 frames
============  ====  ========  ==========================

The normalizer's time constant 2^k_n should be several times the pulse's
width in instance samples, because a pulse raises the running mean while it
lasts. A pulse whose delay at the bottom of the band (u = 1) is B_p instance
samples x 2^8 lies at trial position (B_p - DM0) / DMSTEP. It is recovered
within one DM trial when the best peak of its candidate has a trial d within
1 of that position.

Sifter
~~~~~~

Each instance has up to 16 open clusters. A peak (t, d, w, S/N) covers samples
t - w + 1 to t. It joins an open cluster when all three hold:

* d is at most ``D_tol`` (``SIFT[7:0]``) trials from the cluster's last DM,
* its samples widened by ``T_tol`` (``SIFT[15:8]``) on each side overlap the
  samples of the cluster's peaks,
* w is within a factor 2^W_tol (``SIFT[17:16]``) of the width of the cluster's
  best peak.

The cluster's samples are the hull of its peaks' boxcar intervals. If several
clusters match, the peak joins the first matching slot. Otherwise the peak
opens a cluster in the first free slot, and if all 16 are open, the weakest
(lowest best S/N, then lowest slot) is closed first. At the end of DM trial d
every cluster whose last DM plus ``D_tol`` is at most d closes, and every
cluster closes at the end of the block. The order of candidates closed at one
event is free. The tolerances, the block quota and the dump threshold of a
block are those in force when the engine started it (see Configuration
changes). A restart of the instance leaves its clusters to the rule under
Restart, so the closing of a block that ended before the restart completes.

A closed cluster becomes a candidate. Candidates beyond the block quota
``SIFT[31:24]`` of the block are dropped and counted in ``QUOTA_DROP_COUNT``.
The others go to the queue, and those whose S/N reaches the dump threshold
``THRESH[31:16]`` also go to the ring as trigger requests, whether or not the
queue has room. The sifter never stalls the boxcar stage.

Candidate queue
~~~~~~~~~~~~~~~

Each instance has a queue of 256 candidates. A candidate that finds 256 in the
queue is dropped, ``QUEUE_DROP_COUNT`` increments and the queue drop interrupt
is set. Every candidate that enters sets the candidate interrupt. Software
reads the head in ``CAND_HEAD0`` to ``CAND_HEAD3`` and removes it by writing 1
to ``CAND_POP[0]``. ``CAND_LEVEL`` gives the number queued. The queue loses,
duplicates and reorders nothing.

``CAND_LEVEL`` and ``CAND_HEAD0`` to ``CAND_HEAD3`` show the new head from
the second clock after the write response of a pop. Every read, at any
address, and every further pop, of any instance, is held until then, so a
read issued after the response never sees the old head. A pop while ``CAND_LEVEL`` reads 0 is ignored. A candidate
counts in ``CAND_LEVEL`` only once it is at the head, so the level can read 0
for up to two clocks after a pop when the next candidate was queued in the
same or the previous clock.

======  =======  ===========================================================
Word    Bits     Field
======  =======  ===========================================================
HEAD0   [31:0]   sample t of the best peak, bits [31:0]
HEAD1   [15:0]   sample t, bits [47:32]
HEAD1   [31:16]  zero
HEAD2   [10:0]   DM trial d of the best peak
HEAD2   [13:11]  log2 of the best peak's width
HEAD2   [15:14]  zero
HEAD2   [31:16]  S/N of the best peak, 8 fraction bits
HEAD3   [15:0]   peaks in the cluster, saturating
HEAD3   [31:16]  DM extent, largest minus smallest d of its peaks
======  =======  ===========================================================

The sample t counts from 0 at the stream's frame F0 (``START_FRAME``), and
refers to the top of the band (u = 0). The head words read 0 while the queue
is empty.

Tree dedispersion
~~~~~~~~~~~~~~~~~

An instance can search its blocks with the fast dispersion measure transform
instead of the direct sums above (Zackay and Ofek, "An accurate and efficient
algorithm for detection of radio bursts with an unknown dispersion measure,
for single-dish telescopes and interferometers"). You build a tree plan for
the instance's channel count, the delay table's curve and the trials you want,
write it into the instance's memory window, and select tree mode in the
instance's configuration. The engine then executes the plan once for every
block of 256 samples. The plan's roots are the trials, and their rows take the
place of x_d(t) in the boxcar stage, the sifter and the triggers. Tree mode
takes about log2(C) additions per trial and sample instead of C, so a tree
instance searches many more trials for the same share of the engine.

Setting up a tree instance
''''''''''''''''''''''''''

These steps take an idle instance into tree mode. The sections after them
give the rules that the steps rely on.

1. Load the channelizer mode and the delay table, commit the mode, and wait
   until ``CHAN_ACTIVE[2:0]`` shows its size code. The instance commit
   checks the plan's channel count against M / N_f at the M in force, and M
   is 256 after reset.
2. Choose N_f, which gives the instance channels C = M / N_f, and N_t. Then
   choose the trials and the sweep of each, which is the trial's delay in
   instance samples from the top of the band (u = 0) to the bottom (u = 1).
   Trial d is the root d of the plan, and candidates name it by d.
3. Build the plan with the reference builder and place it in the window, as
   in the example below. The builder needs the delay table entries of the
   instance channels, U(c N_f + floor(N_f / 2)) for c = 0 to C - 1, taken
   from the M values that you load through ``DELAY_DATA``.
4. Check the load. ``plan.load(N_t, M)`` gives the load that admission
   charges (see Sharing the engine), and the loads of all running instances
   together, which their ``LOAD`` registers show, must stay within
   ``LOAD_LIMIT``.
5. Choose a window base, 4 KB aligned, and a size of at least
   ``place.window_bytes``. The window must not overlap the window of another
   running or faulted instance, or the ring window while the ring is enabled.
   The size check of the commit covers only the filterbank ring and the
   records, so it accepts a window too small for the plan and the state
   area, and the first plan or row burst outside the window then faults the
   instance with ``FAULT_WINDOW``.
6. Write ``plan.image()``, 16 R bytes, to memory at the window base plus
   ``place.plan_offset``. The block has no port for this, so write it through
   the memory's own path. The state area needs no initial value.
7. Write the instance's shadow registers (see Configuration), with the tree
   registers set as in the table below.
8. Write 1 to ``CMD[0]`` and wait until ``STATE[12]`` reads 0. An accepted
   commit gives ``STATE[1:0]`` = 1 (running) and ``STATE[11:8]`` =
   ``COMMIT_OK``, and ``LOAD`` then shows ``plan.load(N_t, M)``. A refused
   commit leaves the instance idle with the reason in ``STATE[11:8]`` (see
   Commit). For a tree instance the likely reasons are ``COMMIT_RANGE`` for
   an R below N_DM, ``COMMIT_PLAN`` for a plan whose channel count is not
   M / N_f, ``COMMIT_WINDOW_SIZE``, ``COMMIT_WINDOW_OVERLAP`` and
   ``COMMIT_LOAD``.
9. Read the candidates from the queue (see Candidates and triggers) and
   ``BLOCK_COUNT`` for the blocks searched. Trial d makes no candidate in its
   first W + ceil(sweep_d / 256) blocks, where W is the warm-up count in
   ``BOXCAR[11:8]`` and sweep_d is the root's sweep field.
10. Watch the instance's fault interrupt (``IRQ_STATUS[1]`` of the
    instance, enabled by ``IRQ_ENABLE[1]``). If the instance faults, read
    ``STATE[6:4]`` and, for ``FAULT_PLAN``, ``TREE_FAULT``, then correct the
    plan or the registers as Plan faults describes, write 1 to ``CMD[2]`` to
    clear the fault, and commit again from step 6 or 7.

Leave the plan in memory while the instance runs, because the engine reads
it again for every block. To stop the instance, write 1 to ``CMD[1]``. To
change M under a tree instance, stop the instance, commit the mode and set
the instance up again with a plan for the new channel count.

The project's model holds the reference plan builder
(``dv/model/cor_model/tree_plan.py``). It takes the delay table entries of
the instance channels and the sweep of every trial, and it returns a plan
with its entries, the ring length and slots of every row, and the size of the
state area. ``plan.layout()`` places the plan at the first 64-byte boundary
after the filterbank ring and the records, and the state area at the next
4 KB boundary after the plan. ``place.window_bytes`` is the smallest window
that holds them. The builder stops with an error when a trial would need a
leaf shift above 768, which the engine faults, or a shift above 4,095, which
an entry cannot hold. It halves the sums of the levels at which a sum of
leaves could outgrow 16 bits, so the roots carry the scale 2^-h, where h is
``plan.halvings``, and the S/N does not depend on it except for rounding.

The builder has two rules for splitting a row into its halves, and both write
the same entry format under the same plan rules. By default
(``method="level"``) it rounds each node's split from the node's own delay,
so a channel's delay drifts from round(sweep u(c)), the delay that direct
mode uses, by up to about half a sample per level. With ``method="path"``
each root asks for its trial's delays round(sweep u(c)), and each node picks
the rows of its halves and the shift among the neighbouring rows of each
half by the channels that the whole path misses. A node then holds one row
for each delay of its top channel that a path needs. A channel that is a
sample off loses its share of a pulse one sample wide, so such a pulse
reads a lower S/N in tree mode than in direct mode.
``tree_plan.delay_error(plan, units)`` gives the worst and RMS error of a
plan's channel delays against round(sweep u(c)) over all trials, read from
its entries. The ``tolerance`` argument of the path rule trades entries for
accuracy. Below its default of 1 it gives a half its own row for the exact
delays where every neighbouring row misses more than that share of the
half's channels, and at 0 every delay is exact, which for C = 64 and 24
trials takes 386 entries against 179.

======  =======  ======  ======  ============  ====  ===========  =========
C       N_DM     Rule    R       State area    h     Worst error  RMS error
======  =======  ======  ======  ============  ====  ===========  =========
256     1,024    level   7,421   4.7 MB        0     3            0.66
256     1,024    path    7,368   4.7 MB        0     2            0.53
1,024   2,048    level   19,477  14.0 MB       2     3            0.65
1,024   2,048    path    19,445  14.0 MB       2     2            0.56
4,096   2,048    level   26,088  18.7 MB       4     3            0.65
4,096   2,048    path    26,175  18.8 MB       4     2            0.59
======  =======  ======  ======  ============  ====  ===========  =========

The table gives the builder's plans for a band with f_hi / f_lo = 2.35 and
sweeps of 0 to N_DM - 1 samples, with the errors in samples, as
``dv/model/tests/test_tree.py`` builds and measures them. Over the plans of
the testbenches (C = 16 to 256, N_DM = 32 to 1,024) the level rule's worst
error is 2 samples with an RMS of at most 0.66, and the path rule's is 1 or 2
samples with an RMS of at most 0.53. The path rule takes 1 to 10 s per plan
there and up to about 2 minutes at C = 4,096, against a few seconds for the
level rule.

For example, an instance at M = 256 with N_f = 8 (C = 32), N_t = 2 and 64
trials with sweeps of 0 to 63 samples, on the delay table of a band whose
frequency falls by half from channel 0 to channel 255, is built with
``dv/model`` on the Python path as follows::

   from cor_model import search, tree, tree_plan

   M, nf, nt, ndm = 256, 8, 2, 64
   delay_table = search.unit_table(M)
   units = search.table_entries(delay_table, nf)
   plan = tree_plan.build_plan(units, list(range(ndm)))
   place = plan.layout()
   regs = tree.TreeConfig(plan.channels, plan.count, place.plan_offset,
                          place.state_offset).registers()
   image = plan.image()

``search.unit_table(M)`` stands for the M values that you load into the delay
table, and you pass your own table in its place. The plan has R = 285
entries, 221 rows and 64 roots, in two jobs a block, and its image takes 4,560
bytes. The filterbank ring and the records take 544,768 bytes, so
``place.plan_offset`` is 0x85000, ``place.state_offset`` is 0x87000, the state
area takes 156,160 bytes and ``place.window_bytes`` is 712,704 (0xAE000).
``plan.halvings`` is 0, and ``plan.load(2, 256)`` is 7,553,024, 50.0% of
``LOAD_LIMIT``. With the window at 0x10_0000_0000 you write the image at
0x10_0008_5000 and then these registers.

==================  ============  ============================================
Register            Value         Meaning
==================  ============  ============================================
``NDM``             64            N_DM, the number of root entries
``INTEG``           0x0008_0002   N_f = 8, N_t = 2
``WIN_BASE_LO/HI``  0x0, 0x10     window base 0x10_0000_0000
``WIN_SIZE_LO/HI``  0xAE000, 0x0  at least ``place.window_bytes``
``TREE_MODE``       0x0020_0001   tree mode with C_plan = 32, 1 + C x 2^16
``TREE_ENTRIES``    0x11D         R, which is ``plan.count``
``TREE_PLAN``       0x85000       ``place.plan_offset``
``TREE_STATE``      0x87000       ``place.state_offset``
==================  ============  ============================================

``regs`` holds the four tree register values. The other shadow registers
(``NORM``, ``THRESH``, ``BOXCAR``, ``SIFT`` and the dump registers) are set
as for a direct instance, and ``DM0`` and ``DMSTEP`` may be left at 0.

Configuration
'''''''''''''

Tree mode adds the instance registers ``TREE_SAT_COUNT``, ``TREE_MODE``,
``TREE_ENTRIES``, ``TREE_PLAN``, ``TREE_STATE`` and ``TREE_FAULT`` at offsets
0xAC to 0xC0, listed with their fields under Register map. ``TREE_MODE``,
``TREE_ENTRIES``, ``TREE_PLAN`` and ``TREE_STATE`` are shadow registers like
the others and take effect with a commit.

A commit that changes any field of ``TREE_MODE``, ``TREE_ENTRIES``,
``TREE_PLAN`` or ``TREE_STATE`` of a running instance restarts its stream at
its next block boundary, as a change of N_t does, and so does a change of N_DM
while the instance is in tree mode, because N_DM places the root entries. In tree mode N_DM counts the
plan's root entries, and DM0 and DMSTEP are not used, so ``COMMIT_DELAY`` and
``COMMIT_STEP`` are not checked. The commit checks add these rules for a tree
instance.

* ``COMMIT_RANGE`` when R is below N_DM.
* ``COMMIT_PLAN`` (code 11) when C_plan differs from M / N_f at the M in force
  or at the M of a mode change that has been accepted and has not yet taken
  effect. It is checked after ``COMMIT_NF``.
* The load in the ``COMMIT_LOAD`` check is the tree load below.

A channelizer mode commit is refused with ``COMMIT_PLAN``, checked after
``COMMIT_NF``, when a running tree instance, with its active configuration or
one accepted for its next restart, would get a channel count M / N_f at the new
M other than its C_plan. To change M under a tree instance, stop the instance,
commit the mode and start it again with a plan for the new channel count. A
mode commit that keeps every tree instance's channel count is accepted and
restarts the instances as usual.

Plan
''''

A plan is a list of R entries at the window base plus the plan offset, 16
bytes each, entry i at byte 16 i, little-endian. Every entry forms one row of
256 samples of the current block from two sources A and B,

   row(t) = A(t) + B(t - shift)   for the block's 256 samples t,

where a source is either a leaf, the normalized samples of one instance
channel, or a state row that an earlier entry writes. A is the lower-frequency
half of a tree node and B the higher-frequency half, whose pulse arrives
earlier, so every row is referenced to the arrival time at the bottom of its
node and a sum only reads back in time. The last N_DM entries are the root
entries, entry R - N_DM + d for trial d. A root's row is the trial's
dedispersed series x_d(t) and goes to the boxcar stage instead of memory.

=========  ==========  ========================================================
Bits       Field       Meaning
=========  ==========  ========================================================
[23:0]     A           source A, see the source layout below
[47:24]    B           source B
[59:48]    shift       delay of source B, 0 to 4,095 samples
[60]       halve       the sum is halved
[61]       root        the entry is a root entry
[63:62]                write 0
[83:64]    row         destination row offset, in row slots of 512 bytes
[86:84]    ring        destination ring length log2, 0 to 5
[76:64]    sweep       root entries only, in place of row and ring: the
                       trial's sweep, 0 to 8,191 samples, with bits [86:77]
                       written 0
[127:87]               write 0
=========  ==========  ========================================================

==========  ==========  =======================================================
Source      Bits        Meaning
==========  ==========  =======================================================
kind        [0]         0 leaf, 1 state row
channel     [13:1]      leaf: instance channel c
row         [20:1]      state row: row offset, in row slots of 512 bytes
ring        [23:21]     state row: ring length log2, 0 to 5
==========  ==========  =======================================================

Bits of a source that its kind does not use must be written 0.

A state row is a ring of L = 2^ring block slots of 512 bytes, each holding the
row's 256 samples of one block as 16-bit two's complement values, sample
t mod 256 at byte 2 (t mod 256), little-endian, so a slot is 8 beats. The slot
of block b of the row with offset r lies at

   window base + state offset + 512 (r + (b mod L)).

No two rows may share a slot, so give every row its own slots.
The state area holds every row's slots. It is not cleared at a start, because
the engine never reads a sample written before the stream's start (see
Arithmetic). The plan and the state area must lie inside the instance's
window and outside its filterbank ring and records, and every plan or row
burst outside the window faults the instance with ``FAULT_WINDOW``. With
the reference builder's plans a state area takes about 4.7 MB at C = 256 and
N_DM = 1,024, and 18.7 MB at C = 4,096 and N_DM = 2,048.

Arithmetic
''''''''''

For block b the engine executes entries 0 to R - 1 in order, and entry i forms
for every t from 256 b to 256 b + 255

   sum(t) = A(t) + B(t - shift)

   v(t) = floor((sum(t) + 1) / 2) if halve is set, else sum(t)

   row(t) = sat16(v(t)),

where sat16 clamps to -32,768 to 32,767. Each clamped sample increments
``TREE_SAT_COUNT`` once. A halved sum of two 16-bit values never clamps. A
source's value at sample u is

* for a leaf of channel c, s_c(u) sign-extended to 16 bits, 0 where its SK
  window is flagged (as in Dedispersion), and 0 for u < 0,
* for a state row, the value that the last entry of this stream that wrote the
  row's slot for block floor(u / 256) wrote for sample u, and 0 for u < 0.

A read of a sample before the stream's first sample therefore gives 0 for
leaves and rows alike, and nothing is cleared in memory at a start or restart.
A non-root entry writes row(t) to its destination row's slot of block b. For
root entry R - N_DM + d, x_d(t) = row(t), sign-extended to 20 bits, for the
256 samples of block b, and the boxcar stage proceeds with it as under Boxcar
and threshold.

A row's value is defined when no two rows share a slot, the plan writes each
slot at most once per block, and an entry reads a row's samples of the current
block only after an earlier entry of the block has written them. The reference builder's plans keep these
rules. For a plan that breaks them the values that the instance's rows and
candidates take are free, and the other instances are not affected.

The reference plan builder halves the sums of the levels at which a sum of
leaves could outgrow 16 bits, so a root row is x_d(t) scaled by 2^-h with h
halvings on its path, and the S/N that the boxcar stage gives does not depend
on that scale except for rounding.

Rows that the plan reads back in time need enough slots. A source row read
with shift s reaches back to the slot of block b - ceil(s / 256), so its ring
must hold at least ceil(s / 256) + 1 slots.

Plan faults
'''''''''''

The engine checks every entry that it reads, in plan order, before the entry
is executed. The first entry that breaks one of these rules faults the
instance with cause ``FAULT_PLAN`` (code 4), and ``TREE_FAULT`` records the
entry's index and the rule. A job that runs too long faults it too.

====  ========================================================================
Rule  The entry or job faults when
====  ========================================================================
1     a leaf source names a channel at or beyond C
2     source B is a leaf and shift is above 768
3     source B is a state row and shift is above 256 (L - 1) for its ring
      length L
4     a state row source, or the destination of a non-root entry, has a ring
      length log2 above 5
5     the root bit is set in an entry before R - N_DM, or clear in an entry
      from R - N_DM on
6     a job runs for 4 max(N, K_block) clocks (see Sharing the engine),
      with ``TREE_FAULT[16:0]`` the job's first entry
====  ========================================================================

An entry that breaks several rules reports the lowest one. Bits that the
format says to write 0 are not checked, and neither are the ring bits of a
leaf source. Entries before
the faulting one may have been executed and written, and no row of the
faulting entry or of a later one is written. The fault acts as any other
fault (see Faults).

``TREE_FAULT`` reads 0 from reset until the first plan fault, and then keeps
the entry and rule of the last plan fault until reset. Clearing the fault, a
restart and a later fault of another cause leave it unchanged, so read it
only when ``STATE[6:4]`` shows ``FAULT_PLAN``. The
header ``sw/include/cor_regs.h`` names the rules ``COR_PLAN_LEAF_CHAN`` to
``COR_PLAN_TIME``. A plan that the reference builder wrote for C = M / N_f
and loaded as the steps above describe is built to break none of rules 1 to
5, so one of them points to a plan that was written wrongly, never written,
or read from the wrong offset.

====  =====================  ====================================================
Rule  Header name            What to do
====  =====================  ====================================================
1     ``PLAN_LEAF_CHAN``     Build the plan for C = M / N_f channels and set
                             ``TREE_MODE[28:16]`` to the plan's channel count.
                             Check that ``TREE_PLAN`` holds ``place.plan_offset``
                             and that the image at that offset is the plan's.
2     ``PLAN_LEAF_SHIFT``    The trials' sweeps are too large for the channel
                             count. Use fewer or smaller sweeps, or more
                             instance channels (a smaller N_f).
3     ``PLAN_ROW_SHIFT``     Give the source row a ring of at least
                             ceil(shift / 256) + 1 slots.
4     ``PLAN_RING``          Write ring lengths log2 of 0 to 5 (1 to 32 slots)
                             in every destination and state row source.
5     ``PLAN_ROOT``          Set ``NDM`` to the plan's root count (``plan.ndm``)
                             and ``TREE_ENTRIES`` to its entry count
                             (``plan.count``).
6     ``PLAN_TIME``          The job at the reported entry took four times its
                             charge. Order the entries so that an entry seldom
                             reads the row that the entry just before it wrote,
                             and check the memory latency. A plan of the
                             reference builder keeps within its charge at 100
                             clocks of latency.
====  =====================  ====================================================

A plan or row burst outside the window faults the instance with
``FAULT_WINDOW`` and leaves ``TREE_FAULT`` unchanged. Make the window at
least ``place.window_bytes`` long and check the offsets in ``TREE_PLAN`` and
``TREE_STATE``. A tree instance can also fault with ``FAULT_AXI_RESP`` and
``FAULT_OVERRUN`` as a direct instance does (see Faults).

Sharing the engine
''''''''''''''''''

A tree block is ready when the ring holds every sample through 256 b + 255
and the SK windows covering them are closed, with no wait for a delay. A leaf
read reaches back at most 768 samples, so for a tree instance the engine
reports 256 b - 768 as the oldest sample it still needs of block b.

A tree block is split into jobs of consecutive entries. A job starting at
entry s ends after the first of these: its 256th entry, its 64th root entry,
or entry R - 1. A job's roots therefore fit one accumulator bank and reach the
boxcar stage as at most 64 consecutive trials, as a direct job's do. An
instance's jobs run in order, and a block's last job ends before its next
block's first job starts.

The job's nominal charge, in engine clocks, is

   N = K_row x (non-root entries) + K_root x (root entries) + K_block for the
   block's first job only,

with K_row = 32, K_root = 56 and K_block = 4,096. K_row covers a row's
8-beat write when the filterbank writers run at their full rate beside the
ring writer within the port's 8 outstanding writes, and K_root a root's
record read and write-back. The scheduler grants tree
jobs as it does direct jobs, and charges N to the instance's credit at the
grant. A tree job starts at its grant or at the end of the job before it,
whichever is later, and ends in the clock in which its last entry's sums have
been formed. A direct job ends when its last channel block has been computed
and the window buffer holds none of its channels. If it took E clocks from its start to its end, the credit pays
E - N more at that clock when E exceeds N, so a plan that runs slower than its
charge costs only its own instance's credit. A job that has not ended when E
reaches 4 max(N, K_block) is stopped in that clock and faults its instance
with rule 6. The next job is decided once the tree job has ended, and it is
granted by the rules of Scheduler. The floor of 4 K_block = 16,384 clocks covers the memory round trips
that even a job of one root entry needs. The longest tree job is then
4 x (64 K_root + 192 K_row + K_block), 55,296 clocks.

A single job can take longer than its nominal charge, because its first sums
wait for memory. The engine keeps within the nominal charge of every block, the
sum over its jobs, of a plan that the reference builder writes, at 100 clocks
of memory latency.

Admission charges a tree instance

   load = ceil(2^20 x ((R - N_DM) K_row + N_DM K_root + K_block) / (4 N_t M))

against the same ``LOAD_LIMIT``. A block of the instance lasts 64 N_t M
clocks and the engine spends (R - N_DM) K_row + N_DM K_root + K_block clocks
on it, which gives the factor 2^24 / 64 = 2^20 / 4. For example C = 1,024,
N_DM = 2,048, R = 21,493 and N_t = 4 at M = 4,096 give a load of
11,856,384, about 71% of the engine. The reference builder's plan at that
size has R = 19,477, a block charge of 676,512 clocks and a load of
10,824,192, about 65%. The tree load depends on M, so the mode commit rules
above keep a tree instance's load unchanged.

Candidates and triggers
'''''''''''''''''''''''

A root row is referenced to the plan's bottom channel, and the sweep is that
channel's delay behind channel 0 in samples, Delta(d, C - 1) for the trial's
dispersion. The reference builder writes it so. The boxcar stage subtracts
the trial's sweep from a peak's time, so a candidate's sample t refers to the
top of the band in both modes. In the trigger span the sweep takes the place of ceil(B(d) / 2^8), so
E = F(t) + (sweep + 1) N_t + post.

Trial d of a tree instance stays in warm-up for W + ceil(sweep_d / 256) blocks
instead of W. In those blocks it makes no peak and seeds its statistics again
(the rule for block n < max(W, 1) under Boxcar and threshold applies to every
n < max(W, 1) + ceil(sweep_d / 256)). Every row searched after the warm-up is
then a full sum, and a peak's time less its sweep is never negative.

You read a tree instance's candidates as a direct instance's (see Candidate
queue). ``CAND_HEAD2[10:0]`` gives the trial d, the index of the root in the
plan, which you map to the sweep that you gave the builder for that trial.
The sample t refers to the top of the band, as in direct mode.
``TREE_SAT_COUNT`` counts the sums that were clamped to 16 bits. A clamped row
distorts every root that reads it, so a count that grows shows that the plan
halves too few of its levels for the data.

Restart, stop and fault
'''''''''''''''''''''''

A restart, a stop or a fault of a tree instance drops its pending entries.
The engine issues no read or write burst of the instance after that clock.
Bursts that it issued before complete, and their data and responses are
discarded. Root rows of the instance that reach the boxcar stage after that
clock are stale, as in direct mode (see Restart). The engine starts no job of the instance's new
stream until every row write of its old stream has been answered, so a
write of the old stream never lands after a write of the new stream. The
other instances are not affected.

Memory traffic
''''''''''''''

Per entry, a state row source takes 8 read beats, or 9 when its shift is not a
multiple of 256, a leaf source is read through the window fetch, the entry
itself a quarter of a beat, and the row write 8 beats. A root entry also
reads and writes its trial's 5-beat boxcar record. While tree jobs run, the
dump reader gets less read bandwidth. The tree clients and their caps are in
the memory port tables (see Memory port).

Full-Stokes detection
---------------------

This section specifies full-Stokes detection, which is being added to the
block. The cross products (see Cross products for full Stokes) and the
output unit ``cor_stokes`` are built and tested on their own, but the
detector's Q, U and V sums, the port on ``cor_top``, the registers and the
rate rule are not yet, so none of this is seen at the ports of this release.

Each instance runs Stokes I only, as described under Search arithmetic, or
full Stokes. With full Stokes its detector context also sums Q, U and V over
the same N_f channels and N_t frames as I, and sends each finished instance
sample of I, Q, U and V as one packet on the Stokes output stream. The search
always runs on I, and the I samples, F0 and everything after the detector are
the same with full Stokes on or off.

Stokes sums
~~~~~~~~~~~

Instance sample t of instance channel c has the I sum I_c(t) given under
Detector and integrator, 32 bits and clamped, and the sums::

   S_c(t) = sum over j = 0..N_t - 1 and i = 0..N_f - 1 of PS_(c N_f + i)(F0 + t N_t + j)

for S = Q, U and V, of the terms Pq, Pu and Pv given under Cross products for
full Stokes. Q, U and V are summed in 38-bit two's complement. Every term lies
within plus or minus 2^24 and a sum has at most 4,096 terms, so the sums are
exact in any order and never wrap.

The Stokes shift s (0 to 31) scales each value to 16 bits with rounding to
nearest, ties away from zero, as the U and V terms are scaled, so that
unpolarized Q, U and V keep a zero mean::

   r(x) = x                                        for s = 0
   r(x) = sign(x) floor((|x| + 2^(s-1)) / 2^s)     for s > 0

For x of 0 or more this is floor((x + 2^(s-1)) / 2^s), and for negative x
it is floor((x + 2^(s-1) - 1) / 2^s). The 16-bit outputs are::

   I_out = min(r(I), 65,535)
   S_out = max(-32,768, min(r(S), 32,767))   for S = Q, U and V

A value is saturated when the min or max takes effect, and an I sum that is
held at its own clamp of 2^32 - 1 counts as saturated too, whatever s is.
``STOKES_SAT_COUNT`` counts the saturated values of every sample that is
scaled, up to 4 C per sample, whether its beats are sent or dropped. Samples
whose frames are flagged invalid or gap are not excised on this stream: their
sums are formed from every frame and sent with the flags set.

Stokes output stream
~~~~~~~~~~~~~~~~~~~~

======================  =========  =====  ==============================================
Signal                  Direction  Width  Meaning
======================  =========  =====  ==============================================
``o_stokes_tvalid``     output     1      AXI4-Stream valid
``i_stokes_tready``     input      1      AXI4-Stream ready
``o_stokes_tdata``      output     512    8 instance channels, see below
``o_stokes_tlast``      output     1      last beat of a packet
``o_stokes_tid``        output     2      instance, on every beat of its packet
``o_stokes_tuser``      output     48     see below
======================  =========  =====  ==============================================

A packet is one instance sample of C channels in C/8 beats. Beat j carries
instance channels 8j to 8j + 7, channel 8j + l in bits [64l+63:64l] as
{V, U, Q, I}, I lowest. I is unsigned and Q, U and V are two's complement,
each 16 bits.

=========  =========================================================
tuser      Meaning
=========  =========================================================
[31:0]     instance sample number t, on the first beat only
[39:32]    stream count, on the first beat only
[40]       first beat of a packet
[41]       invalid, on the last beat only
[42]       gap, on the last beat only
[43]       filter saturation, on the last beat only
[44]       FFT saturation, on the last beat only
[45]       Stokes saturation, on the last beat only
[46]       truncated, on the last beat only
[47]       zero
=========  =========================================================

Fields that the table gives for one beat only read 0 on the other beats.
Invalid, gap, filter saturation and FFT saturation are set when any frame of
the sample's N_t frames carries that flag. Stokes saturation is set when any
value of the packet is saturated. Truncated is set when the packet is shorter
than C/8 beats or ends with a closing beat (see Flow control).

Packets of different instances may interleave beat by beat, and a consumer
separates them by ``o_stokes_tid``. Each instance's packets leave in sample
order, with no gap in t other than the samples that were dropped whole. While
a beat is stalled, ``o_stokes_tvalid`` stays high and ``o_stokes_tdata``,
``o_stokes_tlast``, ``o_stokes_tid`` and ``o_stokes_tuser`` hold their
values. Every output of the port is low in reset and in the first clock after
it.

The stream count of an instance is 0 after reset and steps by one, modulo
256, at every restart of its stream (see Restart), a start from idle
included. ``STREAM`` reads it. The sample number t of a packet counts from the
F0 of the stream that its stream count names, so a consumer can time-tag
every packet after drops across a restart: read ``STREAM``, ``START_FRAME``
and ``STREAM`` again, and repeat if the two counts differ. Instance sample t
then starts at frame F0 + t N_t.

Flow control
~~~~~~~~~~~~

The detector never waits for the stream, so a stalled consumer costs Stokes
packets and never the search. A beat is formed once its 8 channels have been
summed, and it waits in its instance's merge buffer of four beats. The merge
moves at most one beat per clock into a FIFO of 32 beats, taking the
instances in round-robin order from the one after the instance it moved
last, and the port offers the FIFO's beats in order, each from the clock
after it was moved at the earliest. The rate rule below keeps every merge
buffer from overflowing, with any stops and faults. A closing beat takes a
move of its own that the rule does not count, and an instance at N_f = 1
can then hold four beats. The last 8 places of the FIFO are
reserved, two for each instance. A packet holds one of its instance's
reserved places from its first beat on, its last beat takes that place, and
the place is free again once that beat has been accepted. Two places let a
packet start while the last beat of the instance's previous packet still
waits at the port.
A beat finds room outside the reserved places when the FIFO holds fewer
than 24 beats at the start of the clock in which the merge moves it, so a
place that a beat leaves is free from the next clock.

* A packet starts only if its first beat finds room outside the reserved
  places and one of its instance's reserved places is free. Otherwise the
  sample is dropped whole, nothing of it is sent, and ``STOKES_DROP_COUNT``
  increments.
* A later beat that finds no room outside the reserved places is dropped, and
  so is every following beat of the packet except its last, which takes the
  reserved place with the truncated flag set. ``STOKES_TRUNC_COUNT``
  increments once for the packet.
* With ``i_stokes_tready`` high and the rate rule below met, no packet is
  ever truncated or dropped.

A stop or a fault of the instance ends a packet whose first beat has been
formed and whose last beat has not. The beats formed before the cut are
moved and tested as usual, the beats not yet formed are not sent, and a
closing beat with zero data, ``o_stokes_tlast``, the truncated flag and the
sample's flags known so far follows them into the reserved place.
``STOKES_TRUNC_COUNT`` increments once for the packet. If the sample was
dropped whole, its closing beat is discarded too. A sample whose sums were still being
accumulated is discarded with the I sums and sends nothing. A commit restart
and a channelizer mode change never cut a packet, because the old stream's
last whole sample leaves the detector in full before the restart.

Configuration and rate rule
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The instance register ``STOKES`` holds the Stokes mode and shift. Both are
captured by the commit like the other shadow registers and take effect at the
context's next instance-sample boundary, without a restart and without any
change to the search. The first packet after full Stokes is switched on is
that of the first sample that starts under full Stokes, whose Q, U and V sums
start from zero, and the last packet after it is switched off is that of the
last sample that started under full Stokes. A new shift applies to the
samples that start after it takes effect. A commit that also changes N_f
restarts the stream at the block boundary, and the new mode and shift then
apply from the new stream's first sample.

A full-Stokes instance sends 4/N_f channels per clock during its sample's
last frame, and every instance can send in the same frame. A commit is
refused with ``COMMIT_STOKES`` if the sum of 48/N_f over the instances in full
Stokes exceeds 96, one beat per clock. Until an instance's new Stokes mode
or N_f has taken effect, it counts in that sum at the larger of its old and
new rates, where an instance in Stokes I only counts 0. N_f does not depend
on M, so a channelizer mode change cannot break the rule.

Registers
~~~~~~~~~

======  ===================  ====  ============================================
Offset  Name                 Type  Fields
======  ===================  ====  ============================================
0xC4    STOKES               RW    [0] full Stokes, [12:8] Stokes shift
0xC8    STREAM               RO    [7:0] stream count
0xCC    STOKES_SAT_COUNT     RO    Stokes values saturated
0xD0    STOKES_TRUNC_COUNT   RO    Stokes packets truncated
0xD4    STOKES_DROP_COUNT    RO    Stokes samples dropped whole
======  ===================  ====  ============================================

The counters saturate like the other instance counters. ``COMMIT_STOKES`` is
refusal code 12, checked after ``COMMIT_PLAN``.

Triggers, pins and dumps
------------------------

A candidate at or above its instance's dump threshold becomes a trigger
request. An accepted request pins the ring segments that hold the voltages
around the candidate, and the dump reader sends each pinned segment on the dump
stream and then frees it. Each instance has its own token bucket and pin
quota, so one instance cannot take the ring or the dump stream from the
others.

Trigger span
~~~~~~~~~~~~

A candidate whose S/N reaches the dump threshold requests a dump of the
voltages around it. With F(t) = F0 + t N_t, a candidate (t, d, w) asks for the
frames f with S <= f < E,

   S = F(t - w + 1) - pre

   E = F(t) + (ceil(B(d) / 2^8) + 1) N_t + post

where B(d) = DM0 + d x DMSTEP is the trial's delay at the bottom of the band
in samples x 2^8, and pre and post are ``DUMP_SPAN[15:0]`` and
``DUMP_SPAN[31:16]`` frames. The span needs at most
n = ceil((E - S) x 4M / 2^SEG_LOG2) + 1 segments at the active M.

F0 (``START_FRAME``), N_t, DM0, DMSTEP, ``DUMP_SPAN``, M and SEG_LOG2 are
taken as they are when the request is checked, which is a few clocks after the
sifter closes the candidate. Frame numbers are 32 bits and S and E are
computed modulo 2^32. Two frame numbers are compared by the sign of their
difference modulo 2^32, so S may lie before frame 0 (S then reads as a
negative number in the header).

The requests of all instances are checked one per clock in the order the
sifter sends them. A request is checked in the order below, and the first
failing check refuses it. A refused request increments ``TRIG_REFUSED_COUNT``
and writes its reason to ``TRIG_STATUS[2:0]``.

====  ==================  ====================================================
Code  Reason              Refused when
====  ==================  ====================================================
1     ``TRIG_RING_OFF``   the ring is not running (``RING_CTRL`` is 0, the
                          ring is stopping or faulted, or its table is being
                          cleared)
2     ``TRIG_INST_OFF``   the instance is not running
3     ``TRIG_BUSY``       the instance already holds a span
4     ``TRIG_QUOTA``      n exceeds its ``PIN_QUOTA``
5     ``TRIG_TOKENS``     its token bucket holds fewer than n whole tokens
6     ``TRIG_NO_SLOT``    the request was accepted, but the walk could pin no
                          slot of the span
7     ``TRIG_FIFO_FULL``  the request found the sifter's trigger queue full
====  ==================  ====================================================

An accepted request takes n tokens and gets the instance's next trigger number
(0 for the first accepted request after reset, counting modulo 2^32). A
request refused with ``TRIG_NO_SLOT`` keeps its tokens and its trigger number
spent, and it is counted when its walk ends. If that refusal meets another
refusal of the same instance in one clock, it is counted one clock later.
Requests are checked as fast as the sifter sends them, so
``TRIG_FIFO_FULL`` is not expected in operation.

Token bucket
~~~~~~~~~~~~

Each instance's bucket counts segments with 28 fraction bits. It gains
``TOKEN[15:0]`` x 2^-28 segments per clock, up to the depth ``TOKEN[26:16]``,
and it is empty after reset. A bucket that reaches the depth holds exactly
the depth, its fraction cleared. A commit that lowers the depth below the
level lowers the level to the depth. A refill and a charge in one clock both
apply. A carry from the fraction reaches the whole tokens one clock after the
fraction wraps, so ``TOKEN_LEVEL`` and the check of a request see a refill up
to two clocks late. The bucket is not reset by a ring stop, a restart or a
fault of its instance.

Pins
~~~~

An accepted span is pinned by a walk over its slots, oldest first. A slot
belongs to the span if it holds a byte of a frame of the span, that is, if
its entry has head_frame <= E - 1 and tail_frame >= S. The walk begins at
slot max(0, W - NSEG), where W is the number of slots the writer had finished
when the request was accepted, and reads one slot per clock. It ends after
the slot that holds the last byte of frame E - 1 (tail_frame > E - 1, or
tail_frame = E - 1 with tail_done set), or at a slot that starts after frame
E - 1 (head_frame > E - 1), which is then not part of the span. The walk
waits until the writer has finished a slot before it reads it, so a span that
ends beyond the writer follows it. A slot is finished once the writer has
moved on from it and every ring write of the slot has been answered, so a
dump never reads a segment ahead of its ring writes. Walks of different instances run at the
same time and share the clock cycles in turn.

For every slot of the span the walk reads the entry of the slot's physical
segment and, if the entry still holds that slot and the segment is neither
the writer's current nor its reserved segment, sets the instance's pin bit.
Otherwise the slot is lost. If the oldest slot the walk reads starts after
frame S (head_frame > S), the part of the span before it is older than the
ring's contents and counts as a lost slot too. A lost slot is reported in
bit 18 of the header of the next packet of the span. The walk pins at most
``PIN_QUOTA`` segments (the quota when the request was accepted), and a span
that needs more, because a mode change closed a segment early inside it, is
cut after its last pinned segment.

The walk and the writer's reservation pass through one sequencer on the
segment table, one operation per clock, and the pin bits are kept beside the
table. Whichever comes first is done first, and the later one sees its
result. A segment may carry the pin bits of several instances, and it is free
again only when every pin bit is clear. An instance's pin bits are cleared
together when the last packet of its span has been sent. A span in which no
slot could be pinned sends no packet and counts in ``TRIG_REFUSED_COUNT``.

An instance's span is held from its acceptance until its last packet has
been accepted on the dump stream, until its walk ends with no slot pinned,
or until a ring stop releases it. ``TRIG_STATUS[4]`` reads 1 meanwhile, and
``TRIG_STATUS[26:16]`` counts the segments the span has pinned. A stop, a
restart or a fault of the instance does not affect a span it holds, because
the ring's contents do not depend on the search. A mode change closes the
writer's segment early, so a span across it has a shorter packet at the
change, and the walk may reach the pin quota and cut the span. A ring stop
or ring fault ends every walk and lets the packets in progress complete. The
dump reader starts reading a packet while the one before it is being sent,
so these are the packet being sent and at most one after it. Every span is
then released, its remaining segments are not sent, and it raises no dump
done interrupt unless its last packet was among those completed.

Dump stream
~~~~~~~~~~~

======================  =========  =====  ==============================================
Signal                  Direction  Width  Meaning
======================  =========  =====  ==============================================
``o_dump_tvalid``       output     1      AXI4-Stream valid
``i_dump_tready``       input      1      AXI4-Stream ready
``o_dump_tdata``        output     512    header or 64 bytes of segment data
``o_dump_tkeep``        output     64     valid bytes of the beat
``o_dump_tlast``        output     1      last beat of a packet
``o_dump_tuser``        output     4      [0] header beat, [1] packet is the last of its
                                          span (every beat), [2] the beat's read had an
                                          error response, [3] zero
``o_dump_tid``          output     2      instance, on every beat of the packet
======================  =========  =====  ==============================================

The dump reader serves the instances that have pinned segments in round-robin
order, one packet per turn, and each instance's segments in slot order. A
packet is a header beat followed by the segment's valid_bytes, 64 bytes per
beat, segment byte 64j + k in bits [8k+7:8k] of data beat j. A segment closed
early therefore gives a shorter packet. ``o_dump_tkeep`` marks the valid bytes
of the last beat, low bytes first, and is all ones on every other beat.
Because valid_bytes is a multiple of 1 KB, it is all ones on every beat in this
release. ``tvalid`` may fall between beats of a packet. A segment is sent
only once the walk has either found the next pinned slot of the span or
ended, because the last packet is marked as such from its header on.
``DUMP_COUNT`` counts a packet when its last beat is accepted, and the dump
done interrupt is set when the last packet of a span has been accepted.

An error response on a dump read is a ring fault (see Voltage ring). The
packet in progress still completes at its full length, so the stream stays
framed, and each beat of the failed read is sent as zero with
``o_dump_tuser[2]`` set.

Header beat, word w in bits [32w+31:32w]:

====  =======  =============================================================
Word  Bits     Field
====  =======  =============================================================
0     [1:0]    instance
0     [15:8]   epoch of the segment
0     [16]     first packet of the span
0     [17]     last packet of the span
0     [18]     a slot of the span before this packet was lost
0     [19]     the span was cut at its end by the pin quota (last packet
               only)
0     [20]     dropped, a frame was dropped from the ring inside this slot
0     [21]     no frame starts in this segment
1     [31:0]   trigger number
2     [31:0]   slot sequence number (seq)
3     [31:0]   first_frame
4     [26:0]   frame_offset
5     [26:0]   valid_bytes
6     [31:0]   span start S, two's complement
7     [31:0]   span end E
8     [9:0]    physical segment
====  =======  =============================================================

Every other header bit is 0.

Memory port
-----------

The block is an AXI4 master with 512-bit data and 40-bit byte addresses. It
issues only incrementing bursts of full 64-byte beats.

======================  =========  =====  =====================================
Signal                  Direction  Width  Meaning
======================  =========  =====  =====================================
``o_m_axi_awvalid``     output     1      write address valid
``i_m_axi_awready``     input      1      write address ready
``o_m_axi_awid``        output     4      write ID
``o_m_axi_awaddr``      output     40     write byte address
``o_m_axi_awlen``       output     8      write burst length
``o_m_axi_awsize``      output     3      write beat size
``o_m_axi_awburst``     output     2      write burst type
``o_m_axi_wvalid``      output     1      write data valid
``i_m_axi_wready``      input      1      write data ready
``o_m_axi_wdata``       output     512    write data
``o_m_axi_wstrb``       output     64     write byte strobes
``o_m_axi_wlast``       output     1      last beat of a write burst
``i_m_axi_bvalid``      input      1      write response valid
``o_m_axi_bready``      output     1      write response ready
``i_m_axi_bid``         input      4      write response ID
``i_m_axi_bresp``       input      2      write response
``o_m_axi_arvalid``     output     1      read address valid
``i_m_axi_arready``     input      1      read address ready
``o_m_axi_arid``        output     4      read ID
``o_m_axi_araddr``      output     40     read byte address
``o_m_axi_arlen``       output     8      read burst length
``o_m_axi_arsize``      output     3      read beat size
``o_m_axi_arburst``     output     2      read burst type
``i_m_axi_rvalid``      input      1      read data valid
``o_m_axi_rready``      output     1      read data ready
``i_m_axi_rid``         input      4      read ID
``i_m_axi_rdata``       input      512    read data
``i_m_axi_rresp``       input      2      read response
``i_m_axi_rlast``       input      1      last beat of a read burst
======================  =========  =====  =====================================

The port has no lock, cache, protection, QoS, region or user signals, so the
interconnect must supply their defaults.

=========================================  ========================================
Signal                                     Value
=========================================  ========================================
``o_m_axi_awid``, ``o_m_axi_arid``         client, see below
``o_m_axi_awsize``, ``o_m_axi_arsize``     6 (64 bytes)
``o_m_axi_awburst``, ``o_m_axi_arburst``   1 (INCR)
``o_m_axi_awlen``, ``o_m_axi_arlen``       beats minus 1
``o_m_axi_wstrb``                          all ones
``o_m_axi_bready``, ``o_m_axi_rready``     high except in reset and in the first
                                           clock after it
=========================================  ========================================

====  =========================  =========  ======  =============================
ID    Client                     Direction  Window  Bursts
====  =========================  =========  ======  =============================
0     ring writer                write      ring    16 beats (1 KB)
1..4  filterbank writer of       write      own     row tile pieces
      instance 0 to 3
5     boxcar record write-back   write      own     record pieces
6     tree row write             write      own     8 beats (one row slot)
8     window fetch               read       own     8 beats, or up to 16 of
                                                    consecutive row tiles when
                                                    C is 16 or 32
9     boxcar record prefetch     read       own     record pieces
10    dump reader                read       ring    segment pieces
11    tree read                  read       own     plan entries, up to 8
                                                    beats, and state row
                                                    sources of 8 or 9 beats,
                                                    in one or two pieces
====  =========================  =========  ======  =============================

The tree clients' owner is the instance whose tree job issues the burst.

These rules hold at the port.

* At most 16 reads and 8 writes are outstanding, and each client stays within
  its own cap below. While the window fetch or the tree read client holds 14
  reads, the record prefetch takes the other 2 as reads complete, and the
  dump reader takes one only as the next rule allows.
* The engine's reads (window fetch, record prefetch and tree read, IDs 8, 9
  and 11) have priority over the dump reader (ID 10). A dump read is granted
  only in a clock in which no engine read below its cap asks and the engine
  holds fewer than 4 reads, each counted from its grant to its last read beat
  or its refusal. A dump read that has asked for 1,024 clocks is granted ahead
  of the engine's reads at the next free read place instead, and the engine's
  reads wait meanwhile. A dump read therefore waits at most 1,024 clocks plus
  the time until an outstanding read completes, and while the engine keeps 4
  or more reads outstanding, the dump reader gets one read of up to 64 beats
  in about every 1,024 clocks, 1/16 of the read data channel.
* No burst crosses a 4 KB boundary, and a request whose address is not
  beat-aligned is refused like a window violation.
* Every burst lies wholly inside its owner's window, an instance window
  ``[WIN_BASE, WIN_BASE + WIN_SIZE)`` or the ring window. A burst that would not
  is never issued, and its owner faults.
* Ring writes have priority over the other writes, which share the rest in
  round-robin order. The other writers are granted only while fewer than 16
  beats of granted writes wait for the write data channel, so their bursts
  wait for the data channel before their grant and hold no outstanding write
  meanwhile. At 100 clocks of memory latency the ring writes keep pace with
  16 bytes per clock.
* Write data follows the order of the write addresses, and a write address is
  issued only when the client holds the whole burst.
* Responses may return in any order across IDs, and read data of different IDs
  may interleave. An SLVERR or DECERR response faults the owner of the
  transaction.
* A record prefetch waits for the write response of the previous write-back of
  the same record.

The caps are set for 100 clocks of memory latency. A burst holds its place
from its grant until its write response or its last read beat, about 110
clocks for a short burst.

======================================  ===============  =====================================================
Client                                  Outstanding cap  Reason
======================================  ===============  =====================================================
ring writer                             8 writes         2 of them reserved, so a 1 KB burst every 64 clocks
                                                         always finds a place
filterbank writer, each instance        4 writes         tile pieces of up to 64 beats at up to 0.0625 beats
                                                         per clock, with room to catch up after a stall
boxcar record write-back                3 writes         a 5-beat record, sometimes in two pieces, every 56
                                                         clocks of tree roots holds about 2.2 writes
tree row write                          6 writes         an 8-beat row every 24 clocks holds about 5 writes,
                                                         more while its data waits behind longer bursts
all writers other than the ring writer  6 writes         leaves the ring writer its 2 reserved writes
window fetch                            14 reads         8-beat reads at 0.96 beats per clock
boxcar record prefetch                  3 reads          a 5-beat record, sometimes in two pieces, every 56
                                                         clocks of tree roots holds about 2.2 reads
dump reader                             2 reads          two reads of up to 64 beats fill its 128-beat buffer
tree read                               14 reads         17 beats in 2 or 3 bursts every 24 clocks of tree
                                                         rows hold 10 to 14 reads, and 2 reads stay for the
                                                         record prefetch and the dump reader
======================================  ===============  =====================================================

A tree job and a direct job never compute at once, but the window fetch
loads the tree executor's leaves while its tree reads run, and the two then
share the 16 reads in turn.

Control port
------------

======================  =========  =====  =====================================
Signal                  Direction  Width  Meaning
======================  =========  =====  =====================================
``i_s_axil_awvalid``    input      1      write address valid
``o_s_axil_awready``    output     1      write address ready
``i_s_axil_awaddr``     input      16     write byte address
``i_s_axil_awprot``     input      3      ignored
``i_s_axil_wvalid``     input      1      write data valid
``o_s_axil_wready``     output     1      write data ready
``i_s_axil_wdata``      input      32     write data
``i_s_axil_wstrb``      input      4      ignored
``o_s_axil_bvalid``     output     1      write response valid
``i_s_axil_bready``     input      1      write response ready
``o_s_axil_bresp``      output     2      write response, always OKAY
``i_s_axil_arvalid``    input      1      read address valid
``o_s_axil_arready``    output     1      read address ready
``i_s_axil_araddr``     input      16     read byte address
``i_s_axil_arprot``     input      3      ignored
``o_s_axil_rvalid``     output     1      read data valid
``i_s_axil_rready``     input      1      read data ready
``o_s_axil_rdata``      output     32     read data
``o_s_axil_rresp``      output     2      read response, always OKAY
======================  =========  =====  =====================================

The control port is an AXI4-Lite slave. ``i_s_axil_awprot``,
``i_s_axil_arprot`` and the write strobes are ignored, so every write is a
full 32-bit word. The write address and data may arrive in either order or
together, and every access is answered OKAY. The ready outputs are driven from
registers, so no input reaches a ready in the same clock.

A write is applied at the earliest in the clock after both its address and
its data have been taken, and only in a clock in which the write response
channel is free (``bvalid`` low, or high with ``bready``). ``bvalid`` rises in
the clock after the write is applied. Writes are
applied one per clock in the order of their handshakes. The slave holds up to
two addresses and two data words that are not yet applied, and ``awready`` or
``wready`` is low in the clock after its two slots fill. A read returns the
register values of the clock in which it is answered, and ``rvalid`` rises in
the next clock. It is answered in the clock of its handshake when the read
response channel is free. Otherwise its address waits in a one-entry slot.
``arready`` is low while the slot is full and while a pop settles (see
Candidate queue). With ``bready`` and ``rready`` held high you can issue one
read and one write, with address and data together, in every clock without
idle clocks.

======================  =========  =====  ====================================
Signal                  Direction  Width  Meaning
======================  =========  =====  ====================================
``o_irq_inst``          output     4      bit i high while any bit of instance
                                          i's ``IRQ_STATUS & IRQ_ENABLE`` is
                                          set
``o_irq_global``        output     1      high while any bit of the global
                                          ``IRQ_STATUS & IRQ_ENABLE`` is set
======================  =========  =====  ====================================

Each interrupt output is a combination of status and enable registers, so it
changes in the clock after the event or the write that changes one of them.

Register map
------------

The AXI4-Lite slave has 32-bit data and a 16-bit byte address. Accesses must be
32-bit aligned, and the two low address bits are ignored. An unmapped address
reads 0 and ignores writes, both with OKAY. Global registers lie below 0x1000.
Instance i has its group at 0x1000 + 0x100 i. The C header
``sw/include/cor_regs.h`` gives every offset, field position and value of this
map. Every RW register, counter, status and interrupt bit resets to 0, and bits
outside the listed fields read 0. A WO register reads 0, and no read has a side
effect. The refusal reasons in ``CHAN_STATUS`` and ``STATE`` are the codes of
``cor_commit_e``.

Global registers:

======  ===================  ====  ============================================
Offset  Name                 Type  Fields
======  ===================  ====  ============================================
0x000   ID                   RO    0x43465242
0x004   VERSION              RO    0x00010001, version 1.1: [31:16] major,
                                   [15:0] minor
0x008   CAPS                 RO    [3:0] log2 max channels, [7:4] instances,
                                   [15:8] lanes, [26:16] max segments,
                                   0x0400404C in the shipped build
0x00C   SCRATCH              RW    [31:0]
0x010   CHAN_MODE            RW    [2:0] size code (0 to 7 for M = 256, 512,
                                   768, 1,024, 1,536, 2,048, 3,072, 4,096),
                                   [8] SWAP_COEF, [9] SWAP_GAIN, [10] SWAP_DELAY
0x014   CHAN_SCALE           RW    [1:0] radix-3 shift, [13:2] radix-2 stage
                                   bits, bit 2 + s for stage s
0x018   CHAN_SHIFT           RW    [3:0] PFB_SHIFT, [11:8] REQ_SHIFT
0x01C   CHAN_COMMIT          WO    [0] commit
0x020   CHAN_STATUS          RO    [0] commit pending, from the commit write
                                   until the change takes effect or the commit
                                   is refused, [1] last commit refused,
                                   [2] invalid frames in progress,
                                   [7:4] refusal reason, [15:8] epoch
0x024   CHAN_ACTIVE          RO    [2:0] active size code, [8] active
                                   coefficient bank, [9] gain bank,
                                   [10] delay bank, [17:16] active radix-3 shift
0x030   COEF_ADDR            RW    [14:0] next coefficient index n
0x034   COEF_DATA            WO    [17:0] h[n]
0x038   GAIN_ADDR            RW    [11:0] next gain channel
0x03C   GAIN_DATA            WO    [15:0] gain
0x040   DELAY_ADDR           RW    [11:0] next delay channel
0x044   DELAY_DATA           WO    [15:0] delay fraction
0x050   RING_BASE_LO         RW    [31:16] ring base bits [31:16], the base is
                                   64 KB aligned
0x054   RING_BASE_HI         RW    [7:0] ring base bits [39:32]
0x058   RING_SEG             RW    [4:0] SEG_LOG2 (16 to 26), [26:16] NSEG
0x05C   RING_CTRL            RW    [0] enable
0x060   RING_STATUS          RO    [0] running, [1] configuration refused,
                                   [2] fault, [25:16] current segment
0x064   RING_SLOT            RO    current slot sequence number
0x080   GAP_COUNT            RO    gap events
0x084   ONEPOL_COUNT         RO    one-polarization beats dropped
0x088   GAP_EXP_LO/HI        RO    expected count at the last gap (64 bits)
0x090   GAP_SEEN_LO/HI       RO    X count seen at the last gap (64 bits)
0x098   PFB_SAT_COUNT        RO    filter saturations
0x09C   FFT_SAT_FLAGS        W1C   [0] radix-3 stage, [1 + s] radix-2 stage s
0x0A0   REQ_SAT_COUNT        RO    requantizer saturations
0x0A4   FRAME_DROP_COUNT     RO    frames dropped at the output FIFO
0x0A8   FRAME_COUNT          RO    frames computed, low 32 bits
0x0AC   RING_DROP_COUNT      RO    frames dropped from the ring
0x0C0   IRQ_STATUS           W1C   [0] gap, [1] one-polarization beat,
                                   [2] FFT saturation, [3] frame drop,
                                   [4] ring fault, [5] mode change done,
                                   [6] mode commit refused, [7] ring drop
0x0C4   IRQ_ENABLE           RW    same bits
======  ===================  ====  ============================================

Counters are 32 bits and saturate at all ones, except ``FRAME_COUNT``, which
is the low word of the frame number and wraps. A counter shows its event two
clocks after the event. The event of a gap, and of a dropped
one-polarization beat, is the second clock after its beat at the sample
input, so ``IRQ_STATUS[0]`` (or ``[1]``) is set from the third clock after the
beat and ``GAP_COUNT`` (or ``ONEPOL_COUNT``) shows it from the fourth.

Ring configuration registers are writable only while ``RING_CTRL`` is 0 and
``RING_STATUS[0]`` is 0. A write while the ring runs is ignored. A write to
``RING_BASE_LO``, ``RING_BASE_HI``, ``RING_SEG`` or ``RING_CTRL`` while a ring
enable is being checked is held without a response until the check ends,
which takes a few clocks, or up to about 360 clocks behind queued instance
commits. Enabling a ring whose window exceeds the
40-bit address space or has NSEG outside 2 to 1,024 is refused
(``RING_STATUS[1]``) and the ring stays stopped. The other checks of an enable
are listed under Voltage ring. ``RING_STATUS[25:16]`` and ``RING_SLOT`` show
the physical segment and sequence number of the writer's current slot. They
are 0 after reset, and after a stop they keep their values until slot 0 of
the next enable starts.

Instance registers, at 0x1000 + 0x100 i:

======  ===================  ====  ============================================
Offset  Name                 Type  Fields
======  ===================  ====  ============================================
0x00    CMD                  WO    [0] commit, [1] stop, [2] clear fault
0x04    STATE                RO    [1:0] state (0 idle, 1 running, 2 faulted),
                                   [6:4] fault cause, [11:8] last commit
                                   result, [12] commit pending
0x08    NDM                  RW    [11:0] number of DM trials (1 to 2,048)
0x0C    DM0                  RW    [19:0] delta_0, samples x 2^8
0x10    DMSTEP               RW    [11:0] delta_step, samples x 2^8
0x14    INTEG                RW    [8:0] N_t (1 to 256), [20:16] N_f (1 to 16)
0x18    NORM                 RW    [3:0] time-constant log2, [5:4] N_sk code
                                   (256, 512, 1,024), [8] SK enable,
                                   [9] zero-DM enable
0x1C    SK_LOW               RW    [15:0] lower SK bound, 12 fraction bits
0x20    SK_HIGH              RW    [15:0] upper SK bound, 12 fraction bits
0x24    THRESH               RW    [15:0] S/N threshold, [31:16] dump threshold,
                                   both unsigned with 8 fraction bits
0x28    BOXCAR               RW    [4:0] scale shift, [11:8] warm-up blocks
0x2C    SIFT                 RW    [7:0] D_tol, [15:8] T_tol, [17:16] W_tol,
                                   [31:24] per-block quota
0x30    WIN_BASE_LO/HI       RW    window base, 40 bits, 4 KB aligned
0x38    WIN_SIZE_LO/HI       RW    window size in bytes, 40 bits
0x40    PIN_QUOTA            RW    [10:0] segments
0x44    TOKEN                RW    [15:0] rate, [26:16] depth (segments)
0x48    DUMP_SPAN            RW    [15:0] pre frames, [31:16] post frames
0x4C    LOAD                 RO    load of the last accepted configuration
                                   (see Admission)
0x50    START_FRAME          RO    frame number F0 of the stream's first frame
0x60    CAND_LEVEL           RO    [8:0] candidates queued
0x64    CAND_HEAD0..3        RO    head candidate, four words
0x74    CAND_POP             WO    [0] pop the head
0x80    EXCISED_COUNT        RO    excised instance samples
0x84    QUOTA_DROP_COUNT     RO    candidates dropped by the block quota
0x88    QUEUE_DROP_COUNT     RO    candidates dropped at a full queue
0x8C    TRIG_REFUSED_COUNT   RO    trigger requests refused
0x90    BLOCK_COUNT          RO    blocks searched (see Boxcar and threshold)
0x94    DUMP_COUNT           RO    dump packets sent
0x98    TRIG_STATUS          RO    [2:0] reason of the last refused trigger
                                   request (see Trigger span), [4] span held,
                                   [26:16] segments pinned by the instance
0x9C    TOKEN_LEVEL          RO    [10:0] whole tokens in the bucket
0xA0    IRQ_STATUS           W1C   [0] candidate queued, [1] fault,
                                   [2] queue drop, [3] commit done,
                                   [4] commit refused, [5] dump done
0xA4    IRQ_ENABLE           RW    same bits
0xA8    SK_FLAG_COUNT        RO    channel windows flagged by spectral kurtosis
0xAC    TREE_SAT_COUNT       RO    tree sums saturated to 16 bits
0xB0    TREE_MODE            RW    [0] tree mode, [28:16] plan channel count
                                   C_plan (16 to 4,096)
0xB4    TREE_ENTRIES         RW    [16:0] entry count R
0xB8    TREE_PLAN            RW    [31:6] plan offset, bytes from the window
                                   base, 64-byte aligned
0xBC    TREE_STATE           RW    [31:12] state area offset, bytes from the
                                   window base, 4 KB aligned
0xC0    TREE_FAULT           RO    [16:0] entry of the last plan fault,
                                   [26:24] its rule
======  ===================  ====  ============================================

The four candidate words are laid out as given under Candidate queue.
``TRIG_STATUS`` and ``TOKEN_LEVEL`` show the state of the clock before the
read, and the reason in ``TRIG_STATUS[2:0]`` stays until the next refused
request. ``DUMP_COUNT``, ``SK_FLAG_COUNT`` and ``TREE_SAT_COUNT`` saturate like the
global counters.

A status bit is set by its event and stays set until software writes 1 to it.

===================  =========================================================
Instance interrupt   Set when
===================  =========================================================
candidate queued     a candidate enters the queue
fault                the instance faults
queue drop           a candidate is dropped at a full queue
commit done          a commit is accepted
commit refused       a commit is refused
dump done            the last packet of a span has been accepted
===================  =========================================================

The global bits are set by a gap, a dropped one-polarization beat, any FFT
stage saturation, a frame dropped at the output FIFO, a ring fault, a mode
change taking effect, a refused mode commit and a frame dropped from the ring.
The ring fault bit is set again in every clock while ``RING_STATUS[2]`` is 1,
so you can clear it only after the ring has stopped with ``RING_CTRL`` at 0.

Requests that meet
------------------

Where two requests can meet on one register, address or resource, the outcome
is the one below.

=================================================  ==================================================
Requests                                           Outcome
=================================================  ==================================================
two writes on the control port                     never applied in one clock, because writes are
                                                   applied one per clock in the order of their
                                                   handshakes
shadow register write while a commit of that       the write changes the shadow for the next commit,
instance, or a mode commit, is pending             and the pending commit keeps the values captured
                                                   at its own write
commit while a commit of the same instance is      the new one is refused with ``COMMIT_BUSY``, and
pending                                            the pending one is still decided, after which
                                                   ``STATE[11:8]`` shows the pending one's result
mode commit while a mode commit is pending, or     refused with ``COMMIT_BUSY``, which
before ``CHAN_ACTIVE`` shows its mode              ``CHAN_STATUS`` then shows
commits of different instances or of the mode,     decided one at a time in the order the bus
and ring enables, close together                   accepted them
table data write while a mode commit is pending    held without a response until ``CHAN_STATUS[0]``
                                                   falls, then a coefficient write goes to the new
                                                   shadow bank
gain or delay data write after ``CHAN_STATUS[0]``  held without a response until the epoch changes,
falls and before the epoch changes                 then written to the new shadow bank
delay data write after the epoch changes, while    held without a response until two clocks after
an instance running at the mode change has not     the last such restart reaches the engine, at most
yet restarted in the engine                        C/4 + 8 clocks after the epoch change, then
                                                   written to the shadow bank
commit while a job of the instance runs            every block the engine has started finishes with
                                                   the old configuration
commit between the engine's start of a block and   the block is searched with the configuration in
its first drained row                              force when the engine started it
restart while the sifter closes the clusters of a  the closing completes and its candidates are
block that ended before the restart                queued
restart, stop or fault while a job of the          the job issues no further reads, the reads it has
instance runs                                      issued complete, and its results are discarded as
                                                   described under Restart, and a restarted stream
                                                   writes its ring only after those reads
restart of a running instance while a complete     the tile is written in full at its old-stream
row tile of the old stream waits for its ring      address before any tile of the new stream, which
write or is being written                          fills the other half of the corner turn meanwhile.
                                                   A restart that changes the window drops the
                                                   tile, or cuts it after its current burst, and
                                                   so does the new stream's first row tile if it
                                                   is complete first (see Restart).
stop or fault while a complete row tile waits      the tile is dropped, and a tile whose write has
for its ring write                                 started is completed
fault or stop of a running instance while a        applied at once, and the pending commit is then
commit of the instance is pending                  refused with ``COMMIT_BUSY``. A stop of an idle
                                                   instance is ignored and its pending commit is
                                                   decided as usual
pop of an empty queue                              ignored, answered OKAY, nothing counted
read or pop right after a pop                      held until the new head shows, two clocks after
                                                   the pop's write response, whatever the address
                                                   of the read or the instance of the pop
pop and a new candidate in one clock               both take effect, but a candidate that finds 256
                                                   queued is dropped even if a pop is in that clock
event and a write of 1 to its status bit in one    the bit stays set
clock
write of 1 to the ring fault interrupt bit while   the bit stays set, because a ring fault sets it in
``RING_STATUS[2]`` is 1                            every clock until ``RING_CTRL`` is 0 and the ring
                                                   has stopped
instance stop or fault in the clock of a mode      the instance leaves running and is not restarted
change
instance stop and fault in one clock               the fault wins, and the instance is faulted with
                                                   its cause and fault interrupt
counter event and a read of the counter in one     the read returns the value before the event,
clock                                              because a counter lags its event by two clocks
read and write of one register in one clock        the read returns the value before the write
pin walk and writer reservation on one segment     ordered by the sequencer, and a reserved or current
                                                   segment counts as overwritten, so its slot is lost
                                                   and never pinned
two instances pinning one segment                  both pin bits are set, and the segment is free
                                                   only when both are clear
trigger while the instance has a span              refused with ``TRIG_BUSY`` and counted, also in
                                                   the clock in which the span's last packet ends
trigger and ring stop or ring fault in one clock   refused with ``TRIG_RING_OFF``
walk ends with no slot and another refusal of the  both are counted, the walk's one clock later
same instance in one clock
token refill and token charge in one clock         both apply
trigger requests of several instances              checked one per clock in the order the sifter
                                                   sends them
pin walks of several instances                     run at the same time and take the sequencer's free
                                                   clocks in turn
pinned segments of several instances at the dump   served in round-robin order, one packet per turn
reader
ring configuration write while the ring runs       ignored
write of 1 to ``RING_CTRL`` while the ring is      checked as usual, and an accepted enable clears
still stopping                                     the segment table once the stop has completed
ring configuration write while a ring enable is    held without a response until the enable is
being checked                                      decided
ring stop while a dump packet is being sent        the packet and at most one read ahead behind it
                                                   complete, then every span is released
record prefetch and write-back of one record       the prefetch waits for the write response
normalizer write into a tile that the engine       never happens, because the write faults the
still has to read                                  instance with ``FAULT_OVERRUN`` instead
=================================================  ==================================================
