#!/usr/bin/env python3
"""Stimulus for the ingest and filter test: python3 gen.py OUTDIR SEED."""

import os
import sys

import numpy as np

MODE_CODES = {256: 0, 512: 1, 768: 2, 1024: 3, 1536: 4, 2048: 5, 3072: 6, 4096: 7}
RESET_CHANNELS = 256
COEF_MAX = (1 << 17) - 1
LOAD_START_DELAY = 100
DRAIN_CLOCKS = 2500

# Each scenario starts in the reset mode. A segment lists the mode it switches
# to, its filter shift, whether new coefficients are loaded for it, the rows it
# streams before the next commit, the input duty cycle and its ingest events
# as (row, kind). A None mode streams the reset mode without a commit.
SCENARIOS = {
    1: dict(fft_drain=300, segments=[
        dict(channels=None, rows=20, duty=0.9,
             events=[(17, "gap_mid"), (19, "onepol")]),
        dict(channels=768, shift=7, load=True, rows=30, duty=0.9, continuous_from=26,
             events=[(18, "gap_mid"), (20, "onepol"), (22, "gap_row"), (24, "gap_y")]),
        dict(channels=256, shift=6, load=True, rows=30, duty=1.0,
             events=[(0, "gap_row"), (20, "gap_row"), (23, "gap_mid")]),
    ]),
    2: dict(fft_drain=1000, segments=[
        dict(channels=None, rows=16, duty=1.0, events=[]),
        dict(channels=4096, shift=8, load=True, rows=21, duty=1.0,
             events=[(16, "gap_mid"), (18, "gap_row")]),
        dict(channels=768, shift=7, load=True, rows=24, duty=1.0,
             events=[(17, "gap_mid")]),
        dict(channels=4096, shift=8, load=False, rows=20, duty=1.0, events=[]),
    ]),
    3: dict(fft_drain=200, segments=[
        dict(channels=1024, shift=7, load=True, at_once=True, rows=40, duty=0.95,
             events=[(16, "gap_mid"), (30, "onepol")]),
        dict(channels=1536, shift=8, load=True, rows=34, duty=0.95,
             events=[(17, "gap_row")]),
        dict(channels=2048, shift=8, load=True, rows=20, duty=1.0,
             events=[(19, "gap_y")]),
    ]),
    4: dict(fft_drain=600, segments=[
        dict(channels=None, rows=17, duty=0.8, events=[(16, "gap_row")]),
        dict(channels=512, shift=6, load=True, rows=30, duty=0.9,
             events=[(15, "onepol"), (16, "gap_row"), (21, "gap_mid")]),
        dict(channels=3072, shift=8, load=True, rows=19, duty=1.0,
             events=[(16, "gap_mid")]),
    ]),
}


def pack_cfg(channels, shift, swap_coef):
    """Pack the shadow configuration as the filter reads it."""
    return (MODE_CODES[channels] << 25) | (shift << 7) | (swap_coef << 2)


class Stimulus:
    """Clock-by-clock stimulus writer that tracks the ingest row position."""

    def __init__(self, rng):
        self.rng = rng
        self.lines = []
        self.count = int(rng.integers(0, 1 << 40)) * 3
        self.channels = RESET_CHANNELS
        self.seg_beats = 0
        self.coef_queue = []
        self.coef_start = 0
        self.switch_pending = None

    @property
    def row_beats(self):
        return self.channels // 4

    def position(self):
        return divmod(self.seg_beats, self.row_beats)

    def random_beat(self):
        return int.from_bytes(self.rng.bytes(6), "little")

    def emit(self, x_valid, y_valid, x_count=None, y_count=None, commit=False, cfg=0):
        flags = int(x_valid) | (int(y_valid) << 1) | (int(commit) << 2)
        addr = data = mode = 0
        if self.coef_queue and len(self.lines) >= self.coef_start:
            addr, data, mode = self.coef_queue.pop(0)
            flags |= 8
        x_count = self.count if x_count is None else x_count
        y_count = self.count if y_count is None else y_count
        self.lines.append(
            f"{flags:x} {self.random_beat():012x} {self.random_beat():012x} "
            f"{x_count & ((1 << 64) - 1):016x} {y_count & ((1 << 64) - 1):016x} "
            f"{addr:x} {data:x} {mode:x} {cfg:x}")

    def beat(self, kind=None, commit=False, cfg=0):
        """Emit one accepted beat, with an optional count break."""
        x_count = y_count = None
        if kind in ("gap_mid", "gap_row"):
            self.count += 3 * int(self.rng.integers(1, 1000))
        elif kind == "gap_y":
            y_count = self.count + 3
        self.emit(True, True, x_count, y_count, commit, cfg)
        self.count += 3
        self.seg_beats += 1
        if self.switch_pending is not None and self.seg_beats % self.row_beats == 0:
            self.channels = self.switch_pending
            self.seg_beats = 0
            self.switch_pending = None
            self.coef_start = len(self.lines) + LOAD_START_DELAY

    def onepol(self):
        if self.rng.integers(0, 2):
            self.emit(True, False)
        else:
            self.emit(False, True)
        self.count += 3

    def idle(self, commit=False, cfg=0):
        self.emit(False, False, commit=commit, cfg=cfg)

    def load(self, channels):
        """Queue a random symmetric prototype in a random write order."""
        half = self.rng.integers(-COEF_MAX - 1, COEF_MAX + 1, size=6 * channels)
        order = self.rng.permutation(6 * channels)
        self.coef_queue = [(int(n), int(half[n]) & 0x3FFFF, MODE_CODES[channels]) for n in order]


def stream_segment(stim, seg, next_seg, rng):
    """Stream one segment's rows and end with the commit of the next one."""
    events = {}
    for row, kind in seg["events"]:
        if kind == "onepol":
            events[(row, int(rng.integers(1, stim.row_beats)))] = kind
        elif kind == "gap_row":
            events[(row, 0)] = kind
        else:
            events[(row, int(rng.integers(1, stim.row_beats)))] = kind
    duty = seg["duty"]
    continuous_from = seg.get("continuous_from", seg["rows"])
    while True:
        row, beat = stim.position()
        done = row >= seg["rows"] and not stim.coef_queue
        if done and next_seg is not None and beat == stim.row_beats // 2:
            cfg = pack_cfg(next_seg["channels"], next_seg["shift"], 1)
            stim.switch_pending = next_seg["channels"]
            stim.beat(commit=True, cfg=cfg)
            while stim.switch_pending is not None:
                stim.beat()
            return
        if done and next_seg is None and beat == 0:
            return
        if row < continuous_from and rng.random() > duty:
            stim.idle()
            continue
        kind = events.pop((row, beat), None)
        if kind == "onepol":
            stim.onepol()
            continue
        stim.beat(kind)


def main():
    outdir = sys.argv[1]
    seed = int(sys.argv[2])
    rng = np.random.default_rng(seed)
    scenario = SCENARIOS[seed]
    segments = scenario["segments"]
    stim = Stimulus(rng)

    # Load the first mode's coefficients, committing at once if it asks for it
    first = segments[0]
    if first.get("at_once"):
        stim.load(first["channels"])
        while stim.coef_queue:
            stim.idle()
        for _ in range(8):
            stim.idle()
        stim.idle(commit=True, cfg=pack_cfg(first["channels"], first["shift"], 1))
        stim.channels = first["channels"]
        stim.coef_start = len(stim.lines) + LOAD_START_DELAY
        for _ in range(20):
            stim.idle()

    for index, seg in enumerate(segments):
        next_seg = segments[index + 1] if index + 1 < len(segments) else None
        if next_seg is not None and next_seg["load"]:
            stim.load(next_seg["channels"])
            stim.coef_start = max(stim.coef_start, len(stim.lines) + LOAD_START_DELAY)
        print(f"segment {index}: {stim.channels} channels, {seg['rows']} rows", flush=True)
        stream_segment(stim, seg, next_seg, rng)

    os.makedirs(outdir, exist_ok=True)
    with open(os.path.join(outdir, "stim.txt"), "w") as out:
        out.write(f"{len(stim.lines)} {DRAIN_CLOCKS} {scenario['fft_drain']}\n")
        out.write("\n".join(stim.lines))
        out.write("\n")
    print(f"wrote {len(stim.lines)} clocks of stimulus", flush=True)


if __name__ == "__main__":
    main()
