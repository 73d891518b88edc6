#!/usr/bin/env python3
"""Control port at full rate: back-to-back writes and reads, with and without backpressure."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "tb"))

import cor_tb_io as io  # noqa: E402

NUM_INST = 4
INST_BASE = 0x1000
INST_STRIDE = 0x100
CAPS_VALUE = 0x0400404C
VERSION_VALUE = 0x00010001
DRAIN_CLOCKS = 48

# Global RW registers and the bits that read back
GLOBAL_RW = {
    io.SCRATCH: 0xFFFFFFFF,
    io.CHAN_MODE: 0x00000707,
    io.CHAN_SCALE: 0x00003FFF,
    io.CHAN_SHIFT: 0x00000F0F,
    io.COEF_ADDR: 0x00007FFF,
    io.GAIN_ADDR: 0x00000FFF,
    0x040: 0x00000FFF,
    io.RING_BASE_LO: 0xFFFF0000,
    io.RING_BASE_HI: 0x000000FF,
    io.RING_SEG: 0x07FF001F,
    io.IRQ_ENABLE: 0x000000FF,
}

# Instance RW registers by offset, and the bits that read back
INST_RW = {
    0x08: 0x00000FFF,
    0x0C: 0x000FFFFF,
    0x10: 0x00000FFF,
    0x14: 0x001F01FF,
    0x18: 0x0000033F,
    0x1C: 0x0000FFFF,
    0x20: 0x0000FFFF,
    0x24: 0xFFFFFFFF,
    0x28: 0x00000F1F,
    0x2C: 0xFF03FFFF,
    0x30: 0xFFFFF000,
    0x34: 0x000000FF,
    0x38: 0xFFFFF000,
    0x3C: 0x000000FF,
    0x40: 0x000007FF,
    0x44: 0x07FFFFFF,
    0x48: 0xFFFFFFFF,
    0xA4: 0x0000003F,
    0xB0: 0x1FFF0001,
    0xB4: 0x0001FFFF,
    0xB8: 0xFFFFFFC0,
    0xBC: 0xFFFFF000,
}

# The window base and size are 4 KB aligned, so only aligned values are written to their low
# words, and the check does not depend on what the slave does with the low 12 bits
ALIGNED_OFFSETS = (0x30, 0x38)

# Registers that read a fixed value in this test: no sample, commit or ring enable is ever
# sent, so every counter, status and W1C bit keeps its reset value
GLOBAL_FIXED = {
    io.ID: io.ID_VALUE,
    io.VERSION: VERSION_VALUE,
    io.CAPS: CAPS_VALUE,
    io.CHAN_STATUS: 0,
    io.CHAN_ACTIVE: 0,
    io.RING_CTRL: 0,
    io.RING_STATUS: 0,
    io.RING_SLOT: 0,
    io.GAP_COUNT: 0,
    io.ONEPOL_COUNT: 0,
    io.GAP_EXP_LO: 0,
    io.GAP_EXP_HI: 0,
    io.GAP_SEEN_LO: 0,
    io.GAP_SEEN_HI: 0,
    io.PFB_SAT_COUNT: 0,
    io.FFT_SAT_FLAGS: 0,
    io.REQ_SAT_COUNT: 0,
    io.FRAME_DROP_COUNT: 0,
    io.FRAME_COUNT: 0,
    io.RING_DROP_COUNT: 0,
    io.IRQ_STATUS: 0,
    io.CHAN_COMMIT: 0,
    io.COEF_DATA: 0,
    io.GAIN_DATA: 0,
    0x044: 0,
}
INST_FIXED = (0x00, 0x04, 0x4C, 0x50, 0x60, 0x74, 0x80, 0x84, 0x88, 0x8C, 0x90, 0x94, 0x98,
              0x9C, 0xA0, 0xA8, 0xAC, 0xC0)

# Addresses that no register decodes
UNMAPPED = (0x028, 0x02C, 0x048, 0x068, 0x0B0, 0x0C8, 0x0FFC, 0x1054, 0x10C4, 0x10FC, 0x13FC,
            0x1408, 0x2010, 0x800C, 0xFFFC)

# Registers that take a write without any effect the test has to follow
W1C_ZERO = (io.FFT_SAT_FLAGS, io.IRQ_STATUS) + tuple(
    INST_BASE + INST_STRIDE * i + 0xA0 for i in range(NUM_INST))


def inst_reg(index, offset):
    return INST_BASE + INST_STRIDE * index + offset


def register_map():
    """(read masks of RW registers, fixed read values) over every address the test uses."""
    rw = dict(GLOBAL_RW)
    for index in range(NUM_INST):
        for offset, mask in INST_RW.items():
            rw[inst_reg(index, offset)] = mask
    fixed = dict(GLOBAL_FIXED)
    for index in range(NUM_INST):
        for offset in INST_FIXED:
            fixed[inst_reg(index, offset)] = 0
    for addr in UNMAPPED:
        fixed[addr] = 0
    return rw, fixed


def write_value(rng, addr):
    value = int(rng.integers(0, 1 << 32))
    if (addr & 0xFF) in ALIGNED_OFFSETS and addr >= INST_BASE:
        value &= 0xFFFFF000
    return value


class Schedule:
    """Clock-by-clock control requests, one line a clock (see the master's play_schedule)."""

    def __init__(self):
        self.lines = []
        self.writes = []
        self.reads = []
        self.pending_aw = []
        self.pending_w = []

    def clock(self, write=None, read=None, bready=1, rready=1, full=0, split=None):
        """One clock. write is (addr, data), queued together unless split is "aw" or "w",
        which queues that half now and leaves the other half for push_pending."""
        aw = w = None
        if write is not None:
            self.writes.append(write)
            if split == "aw":
                aw = write[0]
                self.pending_w.append(write[1])
            elif split == "w":
                w = write[1]
                self.pending_aw.append(write[0])
            else:
                aw, w = write
        if read is not None:
            self.reads.append(read)
        kind = (1 if aw is not None and w is not None else 2 if aw is not None
                else 3 if w is not None else 0)
        self.lines.append(f"{kind:x} {aw or 0:x} {w or 0:x} {int(read is not None):x} "
                          f"{read or 0:x} {bready:x} {rready:x} {full:x}")

    def push_pending(self, bready=1, rready=1):
        """One clock that queues the oldest held address half and the oldest held data half."""
        aw = self.pending_aw.pop(0) if self.pending_aw else None
        w = self.pending_w.pop(0) if self.pending_w else None
        kind = (1 if aw is not None and w is not None else 2 if aw is not None
                else 3 if w is not None else 0)
        self.lines.append(f"{kind:x} {aw or 0:x} {w or 0:x} 0 0 {bready:x} {rready:x} 0")

    def drain(self, clocks=DRAIN_CLOCKS):
        for _ in range(clocks):
            self.clock()

    def save(self, path):
        with open(path, "w", encoding="ascii") as handle:
            handle.write("\n".join(self.lines) + "\n")


def schedule(seed):
    """The schedule of a seed, with its writes and reads in the order they are queued."""
    rng = np.random.default_rng(7300 + seed)
    rw, fixed = register_map()
    rw_addrs = sorted(rw)
    writable = rw_addrs + list(UNMAPPED) + list(W1C_ZERO)
    readable = sorted(set(rw_addrs) | set(fixed))
    sched = Schedule()

    # Reset values, one read a clock
    for addr in readable:
        sched.clock(read=addr, full=1)
    sched.drain()

    # Writes with address and data together in consecutive clocks, each with a read of a
    # register written in this clock or shortly before
    chosen = [rw_addrs[int(k)] for k in rng.permutation(len(rw_addrs))[:40]]
    for number, addr in enumerate(chosen):
        back = int(rng.integers(0, 4))
        read = chosen[max(number - back, 0)]
        sched.clock(write=(addr, write_value(rng, addr)), read=read, full=1)
    sched.drain()

    # Reads taken while the previous read response is held by rready low
    for step in range(6):
        sched.clock(read=readable[int(rng.integers(0, len(readable)))] if step < 3 else None,
                    rready=0)
    for _ in range(60):
        sched.clock(read=readable[int(rng.integers(0, len(readable)))],
                    rready=int(rng.random() < 0.5))
    sched.drain()

    # Writes while bready is low on some clocks
    for step in range(6):
        addr = rw_addrs[int(rng.integers(0, len(rw_addrs)))]
        sched.clock(write=(addr, write_value(rng, addr)) if step < 3 else None, bready=0)
    for _ in range(60):
        addr = writable[int(rng.integers(0, len(writable)))]
        sched.clock(write=(addr, write_value(rng, addr)), bready=int(rng.random() < 0.5))
    sched.drain()

    # Reads and writes in the same clocks, address and data apart at times, with
    # backpressure on both response channels
    for _ in range(300):
        bready = int(rng.random() < 0.75)
        rready = int(rng.random() < 0.75)

        # Queue the held half first, so that addresses and data keep the order of their writes
        if sched.pending_aw or sched.pending_w:
            sched.push_pending(bready, rready)
            continue
        write = read = split = None
        if rng.random() < 0.6:
            addr = writable[int(rng.integers(0, len(writable)))]
            write = (addr, write_value(rng, addr))
            if rng.random() < 0.15:
                split = "aw" if rng.random() < 0.5 else "w"
        if rng.random() < 0.6:
            pick = rng.random()
            if pick < 0.5 and sched.writes:
                read = sched.writes[-1 - int(rng.integers(0, min(4, len(sched.writes))))][0]
            else:
                read = readable[int(rng.integers(0, len(readable)))]
        sched.clock(write=write, read=read, bready=bready, rready=rready, split=split)
    while sched.pending_aw or sched.pending_w:
        sched.push_pending()
    sched.drain()

    # Every register again at full rate, reads and writes together
    for addr in readable:
        target = rw_addrs[int(rng.integers(0, len(rw_addrs)))]
        sched.clock(write=(target, write_value(rng, target)), read=addr, full=1)
    sched.drain(8)
    return sched


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    sched = schedule(seed)
    sched.save(os.path.join(outdir, "lite_schedule.txt"))
    script = io.Script()
    script.log("control requests back to back")
    script.add("axil_schedule", "lite_schedule.txt", "lite_trace.txt")
    script.save(outdir)
    print(f"gen: {len(sched.lines)} clocks, {len(sched.writes)} writes, {len(sched.reads)} reads",
          flush=True)


if __name__ == "__main__":
    main()
