#!/usr/bin/env python3
"""Write the detector stimulus: FFT frames at M = 256 and 768 with four instance contexts."""

import sys
from pathlib import Path

import numpy as np

NUM_INST = 4
LANES = 4
FULL = 1 << 17
RUNNING = 1
IDLE = 0


class Stimulus:
    def __init__(self, rng):
        self.rng = rng
        self.lines = []
        self.state = [IDLE] * NUM_INST
        self.cfg = [(1, 1)] * NUM_INST
        self.frame = 100
        self.epoch = 1
        self.chan_epoch = 1
        self.events = {}

    def line(self, rst=1, valid=0, sof=0, eof=0, flags=0, values=None, restart=None):
        restart = restart or [0] * NUM_INST
        values = values if values is not None else [0] * 16
        fields = [rst, valid, sof, eof, self.frame, self.epoch, flags]
        fields += [v & 0x3FFFF for v in values]
        for inst in range(NUM_INST):
            nf, nt = self.cfg[inst]
            fields += [self.state[inst], restart[inst], nf, nt]
        fields.append(self.chan_epoch)
        self.lines.append(" ".join(f"{f:x}" for f in fields))

    def control(self, action):
        """Apply one control action in the current clock, return the restart pulses."""
        restart = [0] * NUM_INST
        kind = action[0]
        if kind == "start":
            _, inst, nf, nt = action
            self.cfg[inst] = (nf, nt)
            self.state[inst] = RUNNING
            restart[inst] = 1
        elif kind == "stop":
            self.state[action[1]] = IDLE
        return restart

    def idle(self, clocks, actions=()):
        for clock in range(clocks):
            restart = [0] * NUM_INST
            if clock == clocks // 2:
                for action in actions:
                    if action[0] == "reset":
                        continue
                    pulses = self.control(action)
                    restart = [a | b for a, b in zip(restart, pulses)]
            self.line(restart=restart)

    def frame_beats(self, channels, actions=(), scale=None, flags=None, reset_mid=False):
        beats = channels // LANES
        if scale is None:
            scale = int(self.rng.choice([FULL, 1 << 12, 1 << 8, 40]))
        if flags is None:
            flags = 0
            if self.rng.random() < 0.12:
                flags |= 8
            if self.rng.random() < 0.08:
                flags |= 4
            flags |= int(self.rng.integers(0, 4))
        mid = beats // 2
        for beat in range(beats):
            if scale >= FULL:
                values = self.rng.choice([-FULL, FULL - 1, -FULL + 1], size=16)
            else:
                values = self.rng.integers(-scale, scale, size=16)
                if self.rng.random() < 0.05:
                    values[int(self.rng.integers(0, 16))] = -FULL
            restart = [0] * NUM_INST
            rst = 1
            if beat == mid:
                for action in actions:
                    if action[0] == "reset":
                        rst = 0
                        self.state = [IDLE] * NUM_INST
                    else:
                        pulses = self.control(action)
                        restart = [a | b for a, b in zip(restart, pulses)]
            self.line(rst=rst, valid=rst, sof=int(beat == 0), eof=int(beat == beats - 1),
                      flags=flags if beat == beats - 1 else int(self.rng.integers(0, 16)),
                      values=[int(v) for v in values], restart=restart)
            if rst == 0:
                for _ in range(3):
                    self.line(rst=0)
                return False
        self.frame += 1
        return True

    def gap(self):
        for _ in range(int(self.rng.choice([0, 0, 0, 1, 2, 3]))):
            self.line()


def main():
    outdir = Path(sys.argv[1])
    seed = int(sys.argv[2])
    rng = np.random.default_rng(seed)
    stim = Stimulus(rng)
    print(f"gen: seed {seed}")

    # M = 256: start four contexts, restart, stop and start again
    stim.idle(24, [("start", 0, 1, 1), ("start", 1, 4, 2), ("start", 2, 16, 5), ("start", 3, 2, 1)])
    for index in range(40):
        actions = {
            12: [("start", 1, 1, 2)],
            20: [("stop", 3)],
            25: [("start", 3, 16, 1)],
            39: [("start", 2, 3, 2), ("start", 3, 12, 5)],
        }
        stim.frame_beats(256, actions.get(index, ()))
        stim.gap()
    print(f"gen: M = 256 done, {len(stim.lines)} clocks")

    # M = 768: the epoch change restarts 0 and 1 on their own, 0 restarts once more.
    # Instance 0 (N_t = 1) ends its old stream with a whole sample, instance 1
    # (N_t = 2, started at frame 13) with half a sample, which is dropped.
    stim.epoch = 2
    stim.chan_epoch = 2
    for index in range(26):
        actions = {10: [("start", 0, 1, 1)]}
        stim.frame_beats(768, actions.get(index, ()))
        stim.gap()
    print(f"gen: M = 768 done, {len(stim.lines)} clocks")

    # Mode change as at the top level: the channelizer epoch moves on just
    # after the last old-mode frame, and the restart of every running instance
    # follows while that frame's samples are still being passed on. The frames
    # of the new mode come after the FFT latency.
    stim.idle(2)
    stim.chan_epoch = 3
    stim.idle(3)
    running = [inst for inst in range(NUM_INST) if stim.state[inst] == RUNNING]
    stim.line(restart=[int(inst in running) for inst in range(NUM_INST)])
    stim.idle(40)
    stim.epoch = 3
    for index in range(6):
        stim.frame_beats(768)
        stim.gap()
    print(f"gen: mode change with restarts of {running}, {len(stim.lines)} clocks")

    # Frames stop, then a stop and a restart after the last samples are out
    stim.idle(600, [("stop", 1), ("start", 0, 2, 3)])
    print(f"gen: stop of 1 and restart of 0 after the last frame, {len(stim.lines)} clocks")

    # Reset in mid-frame, then a loud stream that saturates its sums
    stim.frame_beats(768, [("reset",)])
    stim.idle(30, [("start", 0, 16, 20), ("start", 1, 3, 1), ("start", 2, 6, 2)])
    for index in range(45):
        stim.frame_beats(768, scale=FULL if index < 25 else None)
        stim.gap()
    # Reset while a sample of the N_t = 1 stream is being passed on
    stim.frame_beats(768)
    for _ in range(24):
        stim.line()
    stim.state = [IDLE] * NUM_INST
    for _ in range(4):
        stim.line(rst=0)
    print(f"gen: reset while a sample is passed on, {len(stim.lines)} clocks")

    # Let the last samples of the streams out
    stim.idle(300)
    print(f"gen: {len(stim.lines)} clocks in all")

    (outdir / "stim.txt").write_text("\n".join(stim.lines) + "\n")


if __name__ == "__main__":
    main()
