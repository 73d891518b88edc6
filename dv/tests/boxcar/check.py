#!/usr/bin/env python3
"""Check boxcar peaks, markers and records against the integer model."""

import copy
import json
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import boxcar_model as model  # noqa: E402

SNR_LOSS = 0.05
RESTART, CONFIG = 1, 2


class Instance:
    """What the boxcar keeps per instance between blocks."""

    def __init__(self, cfg):
        self.cfg = {"ndm": cfg["ndm"], "dm0": 0, "thresh": cfg["thresh"], "shift": cfg["shift"],
                    "warmup": cfg["warmup"]}
        self.block_cfg = dict(self.cfg)
        self.seen = False
        self.block = None
        self.grid = None
        self.fresh = True
        self.warm = 0
        self.segment = 0

    def restart(self):
        self.seen = False
        self.fresh = True
        self.warm = 0
        self.segment += 1


def run_model(cfg, rows, actions):
    """Replay the drain in order, returning events per instance and segment."""
    insts = {inst: Instance(cfg) for inst in cfg["insts"]}
    records = {}
    expected = {}
    interleaved = []
    floats = []
    pending = list(actions)

    def apply(upto):
        while pending and pending[0][0] <= upto:
            action = pending.pop(0)
            state = insts[action[2]]
            if action[1] == RESTART:
                state.restart()
            elif action[1] == CONFIG:
                state.cfg.update({"ndm": action[3], "dm0": action[4], "thresh": action[5], "shift": action[6],
                                  "warmup": action[7]})

    for first in range(0, len(rows), 16):
        group = rows[first:first + 16]
        inst, block, dm = group[0][:3]
        apply(first)
        state = insts[inst]
        stale = [row[7] for row in group]
        x = np.zeros(256, dtype=np.int64)
        for row in group:
            x[64 * row[3] + 16 * row[4]:64 * row[3] + 16 * row[4] + 16] = row[8:]
        out = expected.setdefault(inst, {}).setdefault(state.segment, [])

        # A DM whose first beat is stale never starts
        if stale[0]:
            apply(first + 15)
            continue

        # Block settings and the DM grid are taken at a block's first DM
        if not state.seen or state.block != block:
            grid = (state.cfg["ndm"], state.cfg["dm0"])
            if state.seen and grid != state.grid:
                state.fresh = True
                state.warm = 0
                grid_change = True
            else:
                grid_change = False
            state.seen, state.block, state.grid = True, block, grid
            state.block_cfg = dict(state.cfg)
        else:
            grid_change = False
        peak_ok = not grid_change and state.warm >= state.block_cfg["warmup"]
        record = records.setdefault((inst, dm), model.Record())

        if any(stale):
            # Rows finished before the first stale beat may have made peaks
            cut = stale.index(1)
            scratch = copy.deepcopy(record)
            events, _ = model.search_dm(scratch, x, block, dm, inst, state.block_cfg, peak_ok, state.fresh)
            for event in events:
                if event[0] == model.PEAK and (event[4] % 256) // 64 < cut // 4:
                    out.append((event, True))
            apply(first + 15)
            continue

        events, snrs = model.search_dm(record, x, block, dm, inst, state.block_cfg, peak_ok, state.fresh)
        floats.extend(snrs)
        if group[-1][6]:
            events.append((model.BLOCK_END, inst, block, dm, 0, 0, 0))
            state.fresh = False
            state.warm = min(state.warm + 1, 15)
        out.extend((event, False) for event in events)
        interleaved.extend(events)
        apply(first + 15)
    return expected, interleaved, floats, records


def compare_instance(inst, got, segments, first_block_event):
    """The last segment must match exactly, earlier ones may lose a tail."""
    failures = 0
    if len(segments) == 1:
        want = [event for event, _ in segments[0]]
        if got != want:
            failures += 1
            print(f"check: FAIL instance {inst} events differ (design {len(got)}, model {len(want)})")
            for index, (left, right) in enumerate(zip(got, want)):
                if left != right:
                    print(f"check:   first difference at {index}: design {left} model {right}")
                    break
        return failures
    old = [event for event, _ in segments[0]]
    new = [event for event, _ in segments[1]]
    kept = len(got) - len(new)
    print(f"check: instance {inst} kept {kept} of {len(old)} events of the stream it restarted, "
          f"at least {first_block_event} required; {len(new)} events after the restart")
    if kept < first_block_event or kept > len(old) or got[:kept] != old[:kept] or got[kept:] != new:
        failures += 1
        print(f"check: FAIL instance {inst} events around the restart")
        for index in range(min(len(got), len(old))):
            if got[index] != old[index]:
                print(f"check:   first difference from the old stream at {index}: design {got[index]} "
                      f"model {old[index]}")
                break
    return failures


def main():
    outdir = Path(sys.argv[1])
    cfg = json.loads((outdir / "boxcar_cfg.json").read_text())
    actions = json.loads((outdir / "boxcar_actions.json").read_text())
    rows = [[int(word) for word in line.split()] for line in (outdir / "boxcar_drain.txt").read_text().splitlines()]
    logged = [tuple(int(word) for word in line.split())
              for line in (outdir / "boxcar_events.txt").read_text().splitlines() if line.strip()]
    got = [row[:7] for row in logged]
    restarts = {}
    for line in (outdir / "boxcar_restarts.txt").read_text().splitlines():
        inst, cycle = (int(word) for word in line.split())
        restarts.setdefault(inst, cycle)

    expected, interleaved, floats, records = run_model(cfg, rows, actions)
    failures = 0
    peaks = [event for event in interleaved if event[0] == model.PEAK]
    print(f"check: model {len(interleaved)} required events, {len(peaks)} peaks; design {len(got)} events")

    if not actions:
        # Steady streams keep their order across instances as well
        if got != interleaved:
            failures += 1
            print("check: FAIL event streams differ")
            for index, (left, right) in enumerate(zip(got, interleaved)):
                if left != right:
                    print(f"check:   first difference at {index}: design {left} model {right}")
                    break
    for inst, segments in sorted(expected.items()):
        mine = [event for event in got if event[1] == inst]
        floor = 0
        if len(segments) > 1:
            # Events two blocks before the stale job have left the boxcar by then
            keep_block = cfg["kill_block"] - 1
            floor = sum(1 for event, _ in segments[0] if event[2] < keep_block)
        failures += compare_instance(inst, mine, [segments[key] for key in sorted(segments)], floor)
        if inst in restarts:
            # Nothing of the old stream may leave after the restart clock
            old = len(mine) - len(segments.get(1, []))
            cycles = [row[7] for row in logged if row[1] == inst][:old]
            late = [cycle for cycle in cycles if cycle > restarts[inst]]
            print(f"check: instance {inst} restarted at clock {restarts[inst]}, "
                  f"{len(late)} events of the old stream after it")
            if late:
                failures += 1
                print("check: FAIL events of the restarted stream left after the restart")
    if not peaks:
        failures += 1
        print("check: FAIL no peaks, the test checks nothing")

    # S/N against floating point
    worst = 1.0
    for event, fsnr in zip(peaks, floats):
        ratio = (event[6] / 256.0) / fsnr if np.isfinite(fsnr) and event[6] < 0xFFFF else 1.0
        worst = min(worst, ratio)
    print(f"check: lowest integer to float S/N ratio {worst:.4f}")
    if worst < 1.0 - SNR_LOSS:
        failures += 1
        print(f"check: FAIL S/N more than {SNR_LOSS:.0%} below floating point")

    # Injected pulses are found in the stream they were put in
    pulses = json.loads((outdir / "boxcar_pulses.json").read_text())
    missed = 0
    for inst, segment, dm0, start, width, snr in pulses:
        stream = [event for event, _ in expected[inst][segment]]
        near = [event for event in stream if event[0] == model.PEAK and abs(event[3] - dm0) <= 1
                and start - 128 <= event[4] <= start + (1 << width) + 128 and event in got]
        if not near:
            missed += 1
    print(f"check: {len(pulses) - missed} of {len(pulses)} injected pulses found")
    if missed:
        failures += 1
        print("check: FAIL injected pulses missed")

    # Final record contents
    stored = {}
    for line in (outdir / "boxcar_records.txt").read_text().splitlines():
        inst, dm, beat, value = line.split()
        stored[(int(inst), int(dm), int(beat))] = int(value, 16)
    bad = 0
    for (inst, dm), record in records.items():
        for beat, value in enumerate(model.record_beats(record)):
            if stored.get((inst, dm, beat)) != value:
                bad += 1
    print(f"check: {len(records)} records compared, {bad} beats differ")
    if bad:
        failures += 1
        print("check: FAIL record contents")

    if failures:
        print(f"check: {failures} failures")
        sys.exit(1)
    print("check: boxcar passed")


if __name__ == "__main__":
    try:
        main()
    except FileNotFoundError as missing:
        print(f"check: FAIL missing output {missing.filename}")
        sys.exit(1)
