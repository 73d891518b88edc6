#!/usr/bin/env python3
"""Check boxcar peaks, markers and records against the integer model."""

import copy
import dataclasses
import json
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
import boxcar_model as model  # noqa: E402
from cor_model import search, tree_exec  # noqa: E402

SNR_LOSS = 0.05
# The project model's S/N takes the exact square root, the design's a table
# with a relative error below 2^-8
SNR_MARGIN = 0.01
RESTART, CONFIG, BLOCK_START = 1, 2, 5
STREAM_END = 3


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
        self.starts = []

    def restart(self):
        self.seen = False
        self.fresh = True
        self.warm = 0
        self.segment += 1
        self.starts = []


def sweep_blocks(sweep):
    """Warm-up blocks that a trial's sweep adds, ceil(sweep / 256)."""
    return -(-sweep // 256)


def with_sweep(events, sweep):
    """Events as the design logs them: a peak's time less its trial's sweep,
    and the sweep after the S/N, 0 on markers."""
    result = []
    for event in events:
        if event[0] == model.PEAK:
            result.append(event[:4] + (event[4] - sweep,) + event[5:] + (sweep,))
        else:
            result.append(tuple(event) + (0,))
    return result


def run_model(cfg, rows, actions):
    """Replay the drain in order, returning events per instance and segment."""
    insts = {inst: Instance(cfg) for inst in cfg["insts"]}
    records = {}
    expected = {}
    interleaved = []
    floats = []
    pending = list(actions)
    early = [0]

    def apply(upto):
        while pending and pending[0][0] <= upto:
            action = pending.pop(0)
            inst = action[2]
            state = insts[inst]
            if action[1] == RESTART:
                # Every event of the old stream, then its stream end
                old = expected.setdefault(inst, {}).setdefault(state.segment, [])
                old.append(((STREAM_END, inst, 0, 0, 0, 0, 0, 0), False))
                state.restart()
            elif action[1] == BLOCK_START:
                state.starts.append(dict(state.cfg))
            elif action[1] == CONFIG:
                state.cfg.update({"ndm": action[3], "dm0": action[4], "thresh": action[5], "shift": action[6],
                                  "warmup": action[7]})

    for first in range(0, len(rows), 16):
        group = rows[first:first + 16]
        inst, block, dm = group[0][:3]
        apply(first)
        state = insts[inst]
        stale = [row[7] for row in group]
        sweep = group[0][8]
        x = np.zeros(256, dtype=np.int64)
        for row in group:
            x[64 * row[3] + 16 * row[4]:64 * row[3] + 16 * row[4] + 16] = row[9:]
        out = expected.setdefault(inst, {}).setdefault(state.segment, [])

        # A DM whose first beat is stale never starts
        if stale[0]:
            apply(first + 15)
            continue

        # Block settings and the DM grid are those in force when the engine started the block
        if not state.seen or state.block != block:
            start_cfg = state.starts[block]
            if start_cfg != state.cfg:
                early[0] += 1
            grid = (start_cfg["ndm"], start_cfg["dm0"])
            if state.seen and grid != state.grid:
                state.fresh = True
                state.warm = 0
                grid_change = True
            else:
                grid_change = False
            state.seen, state.block, state.grid = True, block, grid
            state.block_cfg = dict(start_cfg)
        else:
            grid_change = False
        # A trial's sweep lengthens its warm-up
        extra = sweep_blocks(sweep)
        peak_ok = not grid_change and state.warm >= state.block_cfg["warmup"] + extra
        seed = state.fresh or state.warm < max(state.block_cfg["warmup"], 1) + extra
        record = records.setdefault((inst, dm), model.Record())

        if any(stale):
            # Rows finished before the first stale beat make their peaks
            cut = stale.index(1)
            scratch = copy.deepcopy(record)
            events, _ = model.search_dm(scratch, x, block, dm, inst, state.block_cfg, peak_ok, state.fresh, seed)
            for event in events:
                if event[0] == model.PEAK and (event[4] % 256) // 64 < cut // 4:
                    out.extend((kept, False) for kept in with_sweep([event], sweep))
            apply(first + 15)
            continue

        events, snrs = model.search_dm(record, x, block, dm, inst, state.block_cfg, peak_ok, state.fresh, seed)
        floats.extend(snrs)
        if group[-1][6]:
            events.append((model.BLOCK_END, inst, block, dm, 0, 0, 0))
            state.fresh = False
            state.warm += 1
        events = with_sweep(events, sweep)
        out.extend((event, False) for event in events)
        interleaved.extend(events)
        apply(first + 15)
    return expected, interleaved, floats, records, early[0]


def shift_in_force(cfg, inst, block):
    """BOX_SHIFT of an instance's block, from the blocks where it changes."""
    shift = cfg["shift"]
    for first_block, value in cfg.get("shifts", {}).get(str(inst), []):
        if block >= first_block:
            shift = value
    return shift


def tree_model_check(cfg, rows, actions, got, stored):
    """Check the peaks and the final statistics and history of every trial
    that the seed gives sweeps for against the project model's boxcar on
    tree roots, which takes the warm-up and the time less the sweep from the
    specification. The model's S/N takes the exact square root, so a peak
    within SNR_MARGIN of the threshold may be on either side of it."""
    failures = 0
    search_cfg = search.SearchConfig(ndm=cfg["ndm"], snr_thresh=cfg["thresh"], box_shift=cfg["shift"],
                                     warmup=cfg["warmup"])
    for key, sweeps in sorted(cfg["sweeps"].items()):
        inst = int(key)
        epochs = {tuple(epoch) for epoch in cfg["epochs"][key]}
        restarts = sorted(action[0] for action in actions if action[1] == RESTART and action[2] == inst)

        # Block series of every stream, in drain order
        series = {}
        for first in range(0, len(rows), 16):
            if rows[first][0] != inst:
                continue
            segment = sum(1 for beat in restarts if beat <= first)
            block, dm = rows[first][1], rows[first][2]
            values = series.setdefault((segment, block), np.zeros((len(sweeps), 256), dtype=np.int64))
            for row in rows[first:first + 16]:
                values[dm, 64 * row[3] + 16 * row[4]:64 * row[3] + 16 * row[4] + 16] = row[9:]

        # Design peaks of every stream, which the stream ends separate
        design = {}
        segment = 0
        for event in got:
            if event[1] != inst:
                continue
            if event[0] == STREAM_END:
                segment += 1
            elif event[0] == model.PEAK:
                design[(segment, event[2], event[3], (event[4] + event[7] - 256 * event[2]) // 64)] = event

        state = None
        wanted = {}
        row_snr = {}
        row_sample = {}
        quiet_rows = set()
        for (segment, block), values in sorted(series.items()):
            if (segment, block) in epochs or state is None:
                state = search.boxcar_state(len(sweeps))
            block_cfg = dataclasses.replace(search_cfg, box_shift=shift_in_force(cfg, inst, block))
            events, snr, sample, quiet = tree_exec.boxcar_block(values, block, block_cfg, sweeps, state)
            for dm in range(len(sweeps)):
                for row in range(4):
                    row_snr[(segment, block, dm, row)] = snr[dm, row]
                    row_sample[(segment, block, dm, row)] = sample[dm, row]
                    if quiet[dm]:
                        quiet_rows.add((segment, block, dm, row))
            for event in events:
                if event.kind == search.PEAK:
                    row = (event.sample + sweeps[event.dm] - 256 * block) // 64
                    wanted[(segment, block, event.dm, row)] = event

        # Match the peaks row by row
        near = 0
        for place in sorted(set(design) | set(wanted)):
            mine, theirs = design.get(place), wanted.get(place)
            if mine is not None and place in quiet_rows:
                failures += 1
                print(f"check: FAIL instance {inst} stream {place[0]} block {place[1]} trial {place[2]} makes a "
                      f"peak in its warm-up: {mine}")
            elif mine is None or theirs is None:
                if abs(float(np.max(row_snr[place])) - cfg["thresh"]) <= SNR_MARGIN * cfg["thresh"] + 1:
                    near += 1
                    continue
                failures += 1
                print(f"check: FAIL instance {inst} stream {place[0]} block {place[1]} trial {place[2]} row "
                      f"{place[3]}: design {mine}, project model {theirs}")
            else:
                # The design's width may differ only where the model's S/N of both widths tie
                width = mine[5]
                model_snr = float(row_snr[place][width])
                model_sample = int(row_sample[place][width])
                tie = width != theirs.width_log2
                if mine[4] != model_sample or abs(mine[6] - model_snr) > SNR_MARGIN * model_snr + 1 or \
                        (tie and model_snr < theirs.snr * (1.0 - SNR_MARGIN)):
                    failures += 1
                    print(f"check: FAIL instance {inst} peak {mine} against the project model's {theirs}")
                elif tie:
                    near += 1
        print(f"check: instance {inst}: {len(design)} design peaks, {len(wanted)} project model peaks, "
              f"{near} rows on the threshold or on a width tie, {len(quiet_rows) // 4} trial blocks in warm-up")

        # Statistics and history of the last stream's records
        for dm in range(len(sweeps)):
            stats = stored.get((inst, dm, 4))
            if stats is None:
                failures += 1
                print(f"check: FAIL record {inst}.{dm} never written")
                continue
            mean = stats & 0xFFFFFFFF
            mean = mean - (1 << 32) if mean >> 31 else mean
            variance = (stats >> 32) & ((1 << 56) - 1)
            history = []
            for beat in range(4):
                word = stored.get((inst, dm, beat), 0)
                for lane in range(32):
                    value = (word >> (16 * lane)) & 0xFFFF
                    history.append(value - (1 << 16) if value >> 15 else value)
            if mean != int(state.mean[dm]) or variance != int(state.var[dm]) or \
                    history[1:] != [int(value) for value in state.history[dm]]:
                failures += 1
                print(f"check: FAIL record {inst}.{dm} mean {mean} variance {variance}, project model "
                      f"{int(state.mean[dm])} {int(state.var[dm])}, or its history differs")
    return failures


def compare_instance(inst, got, segments):
    """Every event of every stream, each restart's stream end between them."""
    want = [event for segment in segments for event, _ in segment]
    restarts = sum(1 for event in want if event[0] == STREAM_END)
    print(f"check: instance {inst}: design {len(got)} events, model {len(want)} over {len(segments)} streams, "
          f"{restarts} stream ends")
    if got != want:
        print(f"check: FAIL instance {inst} events differ")
        for index, (left, right) in enumerate(zip(got, want)):
            if left != right:
                print(f"check:   first difference at {index}: design {left} model {right}")
                break
        return 1
    return 0


def main():
    outdir = Path(sys.argv[1])
    cfg = json.loads((outdir / "boxcar_cfg.json").read_text())
    actions = json.loads((outdir / "boxcar_actions.json").read_text())
    rows = [[int(word) for word in line.split()] for line in (outdir / "boxcar_drain.txt").read_text().splitlines()]
    logged = [tuple(int(word) for word in line.split())
              for line in (outdir / "boxcar_events.txt").read_text().splitlines() if line.strip()]
    got = [row[:8] for row in logged]
    restarts = {}
    for line in (outdir / "boxcar_restarts.txt").read_text().splitlines():
        inst, cycle = (int(word) for word in line.split())
        restarts.setdefault(inst, cycle)

    expected, interleaved, floats, records, early = run_model(cfg, rows, actions)
    failures = 0
    peaks = [event for event in interleaved if event[0] == model.PEAK]
    print(f"check: model {len(interleaved)} required events, {len(peaks)} peaks; design {len(got)} events")

    if all(action[1] == BLOCK_START for action in actions):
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
        failures += compare_instance(inst, mine, [segments[key] for key in sorted(segments)])
        if inst in restarts:
            # The stream end follows its restart
            ends = [row[8] for row in logged if row[1] == inst and row[0] == STREAM_END]
            print(f"check: instance {inst} restarted at clock {restarts[inst]}, stream ends at {ends}")
            if not ends or ends[0] <= restarts[inst]:
                failures += 1
                print("check: FAIL stream end missing or ahead of its restart")
    changes = sum(1 for action in actions if action[1] == CONFIG)
    print(f"check: {changes} commits, {early} blocks searched with settings older than those in force at "
          "their first row")
    if 5 <= cfg["seed"] <= 8 and early == 0:
        failures += 1
        print("check: FAIL no commit lands between a block's start and its first row")
    if not peaks:
        failures += 1
        print("check: FAIL no peaks, the test checks nothing")

    # S/N in the first searched block, which the warm-up blocks scale
    first = [event for event in peaks if event[2] == cfg["warmup"]]
    for event in first[:4]:
        design = [row[6] / 256 for row in got if row[:5] == event[:5]]
        shown = f"{design[0]:.2f}" if design else "no peak"
        print(f"check: first searched block {event[2]}, trial {event[3]}, sample {event[4]}: model S/N "
              f"{event[6] / 256:.2f}, design {shown}")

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
                and start - 128 <= event[4] + event[7] <= start + (1 << width) + 128 and event in got]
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

    # Tree trials against the project model
    if "sweeps" in cfg:
        failures += tree_model_check(cfg, rows, actions, got, stored)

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
