Coriander-FRB interface
=======================

.. This first version fixes the channelizer path, the ring writer and the
   register map. The search path sections are completed in the same file.

Clock and reset
---------------

Every port is synchronous to ``clk`` (450 MHz). ``rst_n`` is a synchronous,
active-low reset of the whole block, which has one clock domain. While
``rst_n`` is low and in the first clock after it rises, every valid and ready
output is low, so no port accepts a transfer while the logic behind it is in
reset. An access in the second clock after reset is accepted normally.

Sample input
------------

Each polarization presents one beat of three complex samples per clock.

========================  =====  ===================================================
Signal                    Width  Meaning
========================  =====  ===================================================
``i_adc_x_valid``         1      beat present (no ready, the block never stalls it)
``i_adc_x_data``          48     sample k in bits [16k+15:16k], I in the low byte,
                                 Q in the high byte, k = 0 earliest, two's complement
``i_adc_x_count``         64     index of the beat's first sample
``i_adc_y_*``                    the same for the Y polarization
========================  =====  ===================================================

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

where S is the sum of the shifts of the active FFT stages. Each active stage
rounds (half up) when its scale bit is set, and saturates to 18 bits instead of
wrapping. A stage that saturates sets its bit in ``FFT_SAT_FLAGS`` and the
frame's fft_sat flag. The arithmetic inside the FFT is not bit-exact to a
formula. It is required to stay within -60 dBc of the double-precision result
computed with the same coefficients and shifts.

Stage numbering for the scale register: the radix-3 stage, used for M = 768,
1,536 and 3,072, has a 2-bit shift (0 to 3). Radix-2 stage s (0 to 11) has
span 2^(11-s). For M = 2^n or 3 x 2^n the active radix-2 stages are
s = 12 - n to 11. Scale bits of inactive stages are ignored.

Requantizer
-----------

Channel c of either polarization is scaled by its 16-bit unsigned gain g(c),

   out = sat8(round(X x g(c) / 2^(8 + REQ_SHIFT)))

with the same rounding as the filter and ``sat8`` clamping to [-128, 127]. A
complex sample with either part clamped counts once in ``REQ_SAT_COUNT`` and
sets the frame's req_sat flag.

Channel output stream
---------------------

======================  =====  ==============================================
Signal                  Width  Meaning
======================  =====  ==============================================
``o_chan_tvalid``       1      AXI4-Stream valid
``i_chan_tready``       1      AXI4-Stream ready
``o_chan_tdata``        128    4 channels, lane l in bits [32l+31:32l] as
                               {Y.Q, Y.I, X.Q, X.I}, X.I lowest, int8
``o_chan_tlast``        1      last beat of a frame
``o_chan_tuser``        16     see below
======================  =====  ==============================================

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
``i_chan_tready``.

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
refused, with the reason in ``CHAN_STATUS``, if a running instance's channel
decimation N_f does not divide the new M, or while an earlier commit is still
pending. An accepted commit takes effect at the end of the hop row in progress
(the next hop boundary of the old mode), or at once if no sample of the current
mode has been accepted yet.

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

After reset the first frame is mode frame 0, computed once hop rows 0 to 15
have filled, and no frame is invalid.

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
must be written before its tables. A data write issued while a commit is
pending is held without a response until the commit has taken effect, and then
goes to the new shadow bank.

Voltage ring
------------

The ring writer stores the requantized stream, every frame including invalid
frames and frames dropped at the output, 16 bytes per beat in stream order,
into the ring window ``[RING_BASE, RING_BASE + NSEG x 2^SEG_LOG2)``. The window
is divided into NSEG physical segments (2 to 1,024) of 2^SEG_LOG2 bytes (64 KB
to 64 MB). A frame is 4M bytes, a whole number of 1 KB bursts.

Segments are filled in time slots numbered 0, 1, 2 and so on from the ring
enable. Slot 0 starts at the first frame start after the enable. Each slot
takes the next unpinned physical segment after the previous slot's segment,
in physical order with wrap. A segment ends when full, or early at a mode
change, after which the new mode's first frame starts a new slot.

Each physical segment has a table entry:

================  ============================================================
Field             Meaning
================  ============================================================
seq               slot sequence number
first_frame       number of the first frame that starts in the segment
frame_offset      byte offset in the segment where that frame starts
valid_bytes       bytes written in this slot (2^SEG_LOG2 unless closed early)
epoch             mode epoch (increments at each mode change)
written           the segment holds data of slot seq
dropped           a frame was dropped from the ring inside this slot
pins              one pin bit per instance
================  ============================================================

If the memory cannot take ring writes fast enough, whole frames are dropped
from the ring, counted in ``RING_DROP_COUNT``, and the slot is marked dropped.

Register map
------------

The AXI4-Lite slave has 32-bit data and a 16-bit byte address. Accesses must
be 32-bit aligned with all strobes set. An unmapped address reads 0 and
ignores writes, both with OKAY. Global registers lie below 0x1000. Instance i
has its group at 0x1000 + 0x100 i. Field positions are given in
``sw/include/cor_regs.h``.

Global registers:

======  =================  ====  ============================================
Offset  Name               Type  Fields
======  =================  ====  ============================================
0x000   ID                 RO    0x43465242
0x004   VERSION            RO    0x00010000
0x008   CAPS               RO    [3:0] log2 max channels, [7:4] instances,
                                 [15:8] lanes, [26:16] max segments
0x00C   SCRATCH            RW    [31:0]
0x010   CHAN_MODE          RW    [2:0] size code (0 to 7 for M = 256, 512,
                                 768, 1,024, 1,536, 2,048, 3,072, 4,096),
                                 [8] SWAP_COEF, [9] SWAP_GAIN, [10] SWAP_DELAY
0x014   CHAN_SCALE         RW    [1:0] radix-3 shift, [13:2] radix-2 stage
                                 bits, bit 2 + s for stage s
0x018   CHAN_SHIFT         RW    [3:0] PFB_SHIFT, [11:8] REQ_SHIFT
0x01C   CHAN_COMMIT        WO    [0] commit
0x020   CHAN_STATUS        RO    [0] pending, [1] last commit refused,
                                 [2] invalid frames in progress,
                                 [7:4] refusal reason, [15:8] epoch
0x024   CHAN_ACTIVE        RO    [2:0] active size code, [8] active
                                 coefficient bank, [9] gain bank,
                                 [10] delay bank, [17:16] active radix-3 shift
0x030   COEF_ADDR          RW    [14:0]
0x034   COEF_DATA          WO    [17:0]
0x038   GAIN_ADDR          RW    [11:0]
0x03C   GAIN_DATA          WO    [15:0]
0x040   DELAY_ADDR         RW    [11:0]
0x044   DELAY_DATA         WO    [15:0]
0x050   RING_BASE_LO       RW    [31:0], low 16 bits ignored (64 KB aligned)
0x054   RING_BASE_HI       RW    [7:0]
0x058   RING_SEG           RW    [4:0] SEG_LOG2 (16 to 26), [26:16] NSEG
0x05C   RING_CTRL          RW    [0] enable
0x060   RING_STATUS        RO    [0] running, [1] configuration refused,
                                 [2] fault, [25:16] current segment
0x064   RING_SLOT          RO    current slot sequence number
0x080   GAP_COUNT          RO    gap events
0x084   ONEPOL_COUNT       RO    one-polarization beats dropped
0x088   GAP_EXP_LO/HI      RO    expected count at the last gap (64 bits)
0x090   GAP_SEEN_LO/HI     RO    X count seen at the last gap (64 bits)
0x098   PFB_SAT_COUNT      RO    filter saturations
0x09C   FFT_SAT_FLAGS      W1C   [0] radix-3 stage, [1 + s] radix-2 stage s
0x0A0   REQ_SAT_COUNT      RO    requantizer saturations
0x0A4   FRAME_DROP_COUNT   RO    frames dropped at the output FIFO
0x0A8   FRAME_COUNT        RO    frames computed, low 32 bits
0x0AC   RING_DROP_COUNT    RO    frames dropped from the ring
0x0C0   IRQ_STATUS         W1C   [0] gap, [1] one-polarization beat,
                                 [2] FFT saturation, [3] frame drop,
                                 [4] ring fault, [5] mode change done,
                                 [6] mode commit refused, [7] ring drop
0x0C4   IRQ_ENABLE         RW    same bits
======  =================  ====  ============================================

Counters are 32 bits and saturate at all ones. ``o_irq_global`` is high while
any bit of ``IRQ_STATUS & IRQ_ENABLE`` is set.

Ring configuration registers are writable only while ``RING_CTRL`` is 0. A
write while the ring runs is ignored. Enabling a ring whose window exceeds the
40-bit address space or has NSEG outside 2 to 1,024 is refused
(``RING_STATUS[1]``) and the ring stays stopped.

Instance registers, at 0x1000 + 0x100 i:

======  =================  ====  ============================================
Offset  Name               Type  Fields
======  =================  ====  ============================================
0x00    CMD                WO    [0] commit, [1] stop, [2] clear fault
0x04    STATE              RO    [1:0] state (0 idle, 1 running, 2 faulted),
                                 [6:4] fault cause, [11:8] last commit
                                 result, [12] commit pending
0x08    NDM                RW    [11:0] number of DM trials (1 to 2,048)
0x0C    DM0                RW    [19:0] delta_0, samples x 2^8
0x10    DMSTEP             RW    [11:0] delta_step, samples x 2^8
0x14    INTEG              RW    [8:0] N_t (1 to 256), [20:16] N_f (1 to 16)
0x18    NORM               RW    [3:0] time-constant log2, [5:4] N_sk code
                                 (256, 512, 1,024), [8] SK enable,
                                 [9] zero-DM enable
0x1C    SK_LOW             RW    [15:0]
0x20    SK_HIGH            RW    [15:0]
0x24    THRESH             RW    [15:0] S/N threshold, [31:16] dump threshold,
                                 both unsigned with 8 fraction bits
0x28    BOXCAR             RW    [4:0] scale shift, [11:8] warm-up blocks
0x2C    SIFT               RW    [7:0] D_tol, [15:8] T_tol, [17:16] W_tol,
                                 [31:24] per-block quota
0x30    WIN_BASE_LO/HI     RW    window base, 40 bits, 4 KB aligned
0x38    WIN_SIZE_LO/HI     RW    window size in bytes, 40 bits
0x40    PIN_QUOTA          RW    [10:0] segments
0x44    TOKEN              RW    [15:0] rate, [26:16] depth (segments)
0x48    DUMP_SPAN          RW    [15:0] pre frames, [31:16] post frames
0x4C    LOAD               RO    admitted load, ceil(2^20 N_DM / (N_f N_t))
0x60    CAND_LEVEL         RO    [8:0] candidates queued
0x64    CAND_HEAD0..3      RO    head candidate, four words
0x74    CAND_POP           WO    [0] pop the head
0x80    EXCISED_COUNT      RO    excised instance samples
0x84    QUOTA_DROP_COUNT   RO    candidates dropped by the block quota
0x88    QUEUE_DROP_COUNT   RO    candidates dropped at a full queue
0x8C    TRIG_REFUSED_COUNT RO    trigger requests refused
0x90    BLOCK_COUNT        RO    blocks searched
0x94    DUMP_COUNT         RO    segments dumped
0xA0    IRQ_STATUS         W1C   [0] candidate queued, [1] fault,
                                 [2] queue drop, [3] commit done,
                                 [4] commit refused, [5] dump done
0xA4    IRQ_ENABLE         RW    same bits
======  =================  ====  ============================================

Candidate record words: HEAD0 is the sample time [31:0], HEAD1 [15:0] is the
sample time [47:32], HEAD2 holds [10:0] DM index, [13:11] log2 width and
[31:16] S/N, and HEAD3 holds [15:0] peak count and [31:16] DM extent.
