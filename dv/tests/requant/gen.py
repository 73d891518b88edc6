#!/usr/bin/env python3
"""Stimulus for the requantizer test: one line of inputs per clock."""

import json
import sys
from pathlib import Path

import numpy as np

CHANNELS = 4096
LANES = 4
MODES = {256: 0, 512: 1, 768: 2, 1024: 3, 1536: 4, 2048: 5, 3072: 6, 4096: 7}


class Stimulus:
    def __init__(self, rng):
        self.rng = rng
        self.rows = []
        self.frame = 0
        self.epoch = 0
        self.req_shift = 0
        self.gain_bank = 1
        self.pending_writes = []
        self.phases = {}

    def cycle(self, beat=None, tready=1, rst_n=1):
        write = self.pending_writes.pop(0) if self.pending_writes else None
        self.rows.append((beat, self.req_shift, self.gain_bank, write, tready, rst_n))

    def idle(self, count, tready=1):
        for _ in range(count):
            self.cycle(tready=tready)

    def frame_beats(self, channels, scale, shift_changes=False):
        beats = []
        number = self.frame
        self.frame += 1
        flags = int(self.rng.integers(0, 16))
        limit = 1 << 17
        for index in range(channels // LANES):
            samples = self.rng.integers(-limit, limit, size=16, dtype=np.int64)
            samples = np.clip((samples * scale).astype(np.int64), -limit, limit - 1)
            beats.append({
                "sof": int(index == 0),
                "eof": int(index == channels // LANES - 1),
                "frame": number,
                "epoch": self.epoch,
                "mode": MODES[channels],
                "flags": flags,
                "samples": samples,
            })
        return number, beats, shift_changes

    def send_frame(self, channels, scale, ready_fn, gap=0, shift_changes=False):
        number, beats, _ = self.frame_beats(channels, scale)
        for beat in beats:
            if shift_changes and self.rng.random() < 0.05:
                self.req_shift = int(self.rng.integers(0, 16))
            self.cycle(beat, tready=ready_fn())
        for _ in range(gap):
            self.cycle(tready=ready_fn())
        return number

    def load_gains(self, table):
        for channel in range(CHANNELS):
            self.pending_writes.append((channel, int(table[channel])))


def main():
    outdir = Path(sys.argv[1])
    seed = int(sys.argv[2])
    rng = np.random.default_rng(seed)
    stim = Stimulus(rng)
    outdir.mkdir(parents=True, exist_ok=True)

    # Load bank 0 while bank 1 is active, then swap
    table0 = rng.integers(0, 1 << 16, size=CHANNELS)
    table1 = rng.integers(0, 1 << 12, size=CHANNELS)
    stim.load_gains(table0)
    stim.idle(CHANNELS + 4)
    stim.gain_bank = 0
    stim.req_shift = 8
    stim.idle(4)

    # Phase A, small frames with random gaps and random tready, bank 1 loaded alongside
    stim.load_gains(table1)
    phase = []
    while stim.pending_writes:
        channels = int(rng.choice([256, 512, 768]))
        phase.append(stim.send_frame(channels, float(rng.choice([0.02, 0.2, 1.0])),
                                     lambda: int(rng.random() < 0.8),
                                     gap=int(rng.integers(0, 40)), shift_changes=True))
    stim.phases["a"] = phase
    stim.idle(600)

    # Phase B, bank swap, M = 4096 back to back with single-clock stalls
    stim.gain_bank = 1
    stim.req_shift = 4
    stim.epoch = 1
    stim.idle(4)
    phase = []
    stall_gap = int(rng.integers(30, 60))
    counter = [0]

    def single_stalls():
        counter[0] += 1
        return int(counter[0] % stall_gap != 0)

    for _ in range(6):
        phase.append(stim.send_frame(4096, 0.05, single_stalls))
    stim.phases["b"] = phase
    stim.idle(2400)

    # Phase C, M = 1024 back to back into a long stall, whole frames drop
    stim.req_shift = 2
    phase = []
    stall = [0]

    def long_stall():
        stall[0] += 1
        return int(stall[0] > 3000)

    for _ in range(10):
        phase.append(stim.send_frame(1024, 0.01, long_stall))
    stim.phases["c"] = phase
    stim.idle(2400)

    # Phase D, M = 768 with shift changes and random tready, reset in mid-traffic
    stim.epoch = 2
    phase = []
    for index in range(8):
        phase.append(stim.send_frame(768, 1.0, lambda: int(rng.random() < 0.9),
                                     gap=int(rng.integers(0, 8)), shift_changes=True))
        if index == 4:
            stim.cycle(rst_n=0)
            stim.cycle(rst_n=0)
    stim.phases["d"] = phase

    # Phase E, bank swap mid-frame reads the latched bank
    stim.gain_bank = 0
    number, beats, _ = stim.frame_beats(512, 0.5)
    for index, beat in enumerate(beats):
        if index == 40:
            stim.gain_bank = 1
        stim.cycle(beat, tready=1)
    stim.phases["e"] = [number]
    stim.idle(400)

    # Write one line per clock
    with open(outdir / "stim.txt", "w") as handle:
        for beat, shift, bank, write, tready, rst_n in stim.rows:
            if beat is None:
                head = "0 0 0 0 0 0 0"
                values = ["0"] * 16
            else:
                head = f"1 {beat['sof']} {beat['eof']} {beat['frame']:x} {beat['epoch']:x} " \
                       f"{beat['mode']} {beat['flags']:x}"
                values = [f"{int(v) & 0x3ffff:x}" for v in beat["samples"]]
            if write is None:
                gain = "0 0 0"
            else:
                gain = f"1 {write[0]:x} {write[1]:x}"
            handle.write(f"{rst_n} {head} {shift:x} {bank} {gain} {tready} {' '.join(values)}\n")
    (outdir / "phases.json").write_text(json.dumps(stim.phases))
    print(f"gen: {len(stim.rows)} clocks, {stim.frame} frames")


if __name__ == "__main__":
    main()
