#!/usr/bin/env python3
"""Write drain beats with injected pulses for the boxcar test."""

import json
import sys
from pathlib import Path

import numpy as np

RESTART, CONFIG, READ_FAULT, WRITE_FAULT, BLOCK_START = 1, 2, 3, 4, 5


def block_starts(actions, beat, inst, block, blocks):
    """Start block 0 at its first beat, and every next block one block early."""
    if block == 0:
        actions.append([beat, BLOCK_START, inst, 0, 0, 0, 0, 0])
    if block + 1 < blocks:
        actions.append([beat, BLOCK_START, inst, 0, 0, 0, 0, 0])


def steady(rng, seed):
    """The plain streams of the first four seeds."""
    # Fourteen DMs put the record of DM 12 across a 4 KB page
    ndm = 14 if seed % 4 == 3 else int(rng.integers(3, 6))
    blocks = 8
    insts = [0, 2] if seed % 2 and ndm < 10 else [1]
    cfg = {"shift": int(rng.integers(0, 4)), "thresh": int(rng.integers(5, 8)) * 256, "warmup": 2,
           "ndm": ndm, "blocks": blocks, "insts": insts}
    sigma = float(rng.uniform(20, 200)) * (1 << cfg["shift"])
    offset = float(rng.uniform(-500, 500))

    series = {}
    pulses = []
    for inst in insts:
        for dm in range(ndm):
            data = rng.normal(offset, sigma, size=blocks * 256)
            series[(inst, dm)] = data
        for block in range(cfg["warmup"], blocks):
            if rng.random() < 0.7:
                width = int(rng.integers(0, 8))
                w = 1 << width
                start = block * 256 + int(rng.integers(0, 256 - 1))
                snr = float(rng.uniform(12, 30))
                dm0 = int(rng.integers(0, ndm))
                for dm in range(ndm):
                    fall = max(0.0, 1.0 - 0.4 * abs(dm - dm0))
                    amplitude = snr * sigma / np.sqrt(w) * fall
                    end = min(start + w, blocks * 256)
                    series[(inst, dm)][start:end] += amplitude
                pulses.append((inst, 0, dm0, start, width, snr))

    beats = []
    actions = []
    for block in range(blocks):
        for inst in insts:
            block_starts(actions, len(beats), inst, block, blocks)
            for dm in range(ndm):
                values = np.clip(np.round(series[(inst, dm)][block * 256:(block + 1) * 256]), -(1 << 19), (1 << 19) - 1)
                for row in range(4):
                    for part in range(4):
                        chunk = values[64 * row + 16 * part:64 * row + 16 * part + 16].astype(int)
                        last_dm = int(row == 3 and part == 3)
                        last_block = int(last_dm and dm == ndm - 1)
                        beats.append([inst, block, dm, row, part, last_dm, last_block, 0, 0] + list(chunk))
    return cfg, beats, pulses, actions


def throughput(rng):
    """Seed 9: two instances of 24 DMs each, one block of each in turn, every
    beat offered in the clock after the last one. The engine starts blocks in
    drain order, each one block ahead."""
    ndm, blocks, insts = 24, 6, [0, 2]
    cfg = {"shift": 2, "thresh": 7 * 256, "warmup": 1, "ndm": ndm, "blocks": blocks, "insts": insts,
           "burst": 1}
    sigma = 60.0 * 4
    beats = []
    actions = []
    pulses = []
    for block in range(blocks):
        for inst in insts:
            pulse = True if block >= cfg["warmup"] else None
            data, found = block_series(rng, ndm, sigma, 0.0, pulse)
            if found is not None:
                dm0, start, width, snr = found
                pulses.append((inst, 0, dm0, block * 256 + start, width, snr))
            if block == 0 and inst == insts[0]:
                actions.append([0, BLOCK_START, inst, 0, 0, 0, 0, 0])
            following = (insts[1], block) if inst == insts[0] else (insts[0], block + 1)
            if following[1] < blocks:
                actions.append([len(beats), BLOCK_START, following[0], 0, 0, 0, 0, 0])
            values = np.clip(np.round(data), -(1 << 19), (1 << 19) - 1).astype(int)
            append_block(beats, inst, block, values)
    return cfg, beats, pulses, actions


def blank_start(rng):
    """Seed 10: a blank first block, as the normalizer gives at a stream start,
    then noise, with a pulse in every searched block."""
    ndm, blocks, insts = 4, 6, [1]
    cfg = {"shift": 1, "thresh": 6 * 256, "warmup": 2, "ndm": ndm, "blocks": blocks, "insts": insts}
    sigma = 80.0 * 2
    beats = []
    actions = []
    pulses = []
    for block in range(blocks):
        if block == 0:
            data = np.zeros((ndm, 256))
        else:
            data, found = block_series(rng, ndm, sigma, 30.0, True if block >= cfg["warmup"] else None)
            if found is not None:
                dm0, start, width, snr = found
                pulses.append((insts[0], 0, dm0, block * 256 + start, width, snr))
        block_starts(actions, len(beats), insts[0], block, blocks)
        append_block(beats, insts[0], block, np.round(data).astype(int))
    return cfg, beats, pulses, actions


def warm_blocks(warmup, sweep):
    """Blocks of a trial without peaks, W + ceil(sweep / 256)."""
    return warmup + -(-sweep // 256)


def tree_sweeps(rng):
    """Seed 11: a tree instance whose trials' sweeps lie on both sides of
    block edges, up to the largest of 8,191 samples, beside a direct
    instance. The warm-up count of 14 makes the longest warm-up 46 blocks,
    past a 4-bit block count. Every block holds a pulse, in the warm-ups as
    well, where it must make no peak."""
    tree_inst, direct_inst = 0, 2
    sweeps = {tree_inst: [0, 255, 256, 257, 1500, 8191], direct_inst: [0, 0]}
    warmup, blocks = 14, 48
    cfg = {"shift": 1, "thresh": 7 * 256, "warmup": warmup, "ndm": len(sweeps[tree_inst]), "blocks": blocks,
           "insts": [tree_inst, direct_inst], "sweeps": {str(inst): value for inst, value in sweeps.items()},
           "epochs": {str(tree_inst): [[0, 0]], str(direct_inst): [[0, 0]]}}
    sigma = 70.0 * 2
    beats = []
    actions = []
    pulses = []
    for block in range(blocks):
        for inst in cfg["insts"]:
            data, found = block_series(rng, len(sweeps[inst]), sigma, 40.0, True)
            dm0, start, width, snr = found
            if block >= warm_blocks(warmup, sweeps[inst][dm0]):
                pulses.append((inst, 0, dm0, block * 256 + start, width, snr))
            block_starts(actions, len(beats), inst, block, blocks)
            values = np.clip(np.round(data), -(1 << 19), (1 << 19) - 1).astype(int)
            append_block(beats, inst, block, values, sweeps[inst])
    return cfg, beats, pulses, actions


def tree_restart(rng):
    """Seed 12: a tree instance with sweeps of 0, 200 and 600 samples that is
    restarted in mid-stream and then changes its DM grid. Each starts every
    trial's warm-up of W + ceil(sweep / 256) blocks again, and pulses in
    those blocks must make no peak."""
    inst = 1
    sweeps = [0, 200, 600]
    warmup, first_blocks, second_blocks, grid_block = 2, 7, 11, 5
    cfg = {"shift": 2, "thresh": 7 * 256, "warmup": warmup, "ndm": len(sweeps), "insts": [inst],
           "blocks": first_blocks + second_blocks, "sweeps": {str(inst): sweeps},
           "epochs": {str(inst): [[0, 0], [1, 0], [1, grid_block]]}}
    sigma = 90.0 * 4
    beats = []
    actions = []
    pulses = []
    for segment, blocks in ((0, first_blocks), (1, second_blocks)):
        epoch = 0
        for block in range(blocks):
            if segment == 1 and block == 0:
                actions.append([len(beats), RESTART, inst, 0, 0, 0, 0, 0])
            if segment == 1 and block == grid_block - 1:
                # The commit lands before the engine starts the next block
                actions.append([len(beats), CONFIG, inst, len(sweeps), 3, cfg["thresh"], cfg["shift"], warmup])
            if segment == 1 and block == grid_block:
                epoch = grid_block
            data, found = block_series(rng, len(sweeps), sigma, -25.0, True)
            dm0, start, width, snr = found
            if block - epoch >= warm_blocks(warmup, sweeps[dm0]):
                pulses.append((inst, segment, dm0, block * 256 + start, width, snr))
            block_starts(actions, len(beats), inst, block, blocks)
            values = np.clip(np.round(data), -(1 << 19), (1 << 19) - 1).astype(int)
            append_block(beats, inst, block, values, sweeps)
    return cfg, beats, pulses, actions


def wide_shifts(rng):
    """Seed 13: shifts at the top of BOX_SHIFT beside a plain instance.
    Instance 1 runs at 23 and then at 24, instance 2 at 27 and instance 3 at
    31, each from a commit ahead of the block it first applies to. Their
    samples span most of the 20-bit range, so that every y_d is 0 and their
    pulses must make no peak. Instance 0 at shift 2 carries the pulses that
    must be found."""
    ndm, blocks, warmup = 3, 8, 2
    insts = [0, 1, 2, 3]
    shifts = {0: [[0, 2]], 1: [[0, 23], [4, 24]], 2: [[0, 27]], 3: [[0, 31]]}
    thresh = 7 * 256
    cfg = {"shift": 2, "thresh": thresh, "warmup": warmup, "ndm": ndm, "blocks": blocks, "insts": insts,
           "sweeps": {str(inst): [0] * ndm for inst in insts},
           "epochs": {str(inst): [[0, 0]] for inst in insts},
           "shifts": {str(inst): value for inst, value in shifts.items()}}
    sigma = {0: 90.0 * 4, 1: 60000.0, 2: 90000.0, 3: 120000.0}
    offset = {0: 20.0, 1: -3000.0, 2: 150000.0, 3: -80000.0}
    beats = []
    actions = []
    pulses = []
    for block in range(blocks):
        for inst in insts:
            # Commit each shift ahead of the block start that takes it
            for first_block, shift in shifts[inst]:
                if (first_block == 0 and block == 0) or (first_block > 0 and block == first_block - 1):
                    actions.append([len(beats), CONFIG, inst, ndm, 0, thresh, shift, warmup])
            data, found = block_series(rng, ndm, sigma[inst], offset[inst], True if block >= warmup else None)
            if found is not None and inst == 0:
                dm0, start, width, snr = found
                pulses.append((inst, 0, dm0, block * 256 + start, width, snr))
            block_starts(actions, len(beats), inst, block, blocks)
            values = np.clip(np.round(data), -(1 << 19), (1 << 19) - 1).astype(int)
            append_block(beats, inst, block, values)
    return cfg, beats, pulses, actions


def append_block(beats, inst, block, values, sweeps=None):
    """Drain beats of every DM of one block, each trial with its sweep."""
    ndm = values.shape[0]
    sweeps = sweeps if sweeps is not None else [0] * ndm
    for dm in range(ndm):
        for row in range(4):
            for part in range(4):
                chunk = values[dm, 64 * row + 16 * part:64 * row + 16 * part + 16]
                last_dm = int(row == 3 and part == 3)
                last_block = int(last_dm and dm == ndm - 1)
                beats.append([inst, block, dm, row, part, last_dm, last_block, 0, sweeps[dm]] + list(chunk))


def block_series(rng, ndm, sigma, offset, pulse, earliest=0):
    """Noise for every DM of one block, with an optional dispersed pulse."""
    data = rng.normal(offset, sigma, size=(ndm, 256))
    if pulse is None:
        return data, None
    width = int(rng.integers(0, 7 if earliest else 8))
    w = 1 << width
    start = int(rng.integers(earliest, 256 - w + 1))
    snr = float(rng.uniform(14, 30))
    dm0 = int(rng.integers(0, ndm))
    for dm in range(ndm):
        fall = max(0.0, 1.0 - 0.4 * abs(dm - dm0))
        data[dm, start:start + w] += snr * sigma / np.sqrt(w) * fall
    return data, (dm0, start, width, snr)


def scenario(rng, seed):
    """Two instances from seed 5 on: one is restarted with a stale job in
    flight, its record reads or writes may be refused, and the other takes a
    commit in mid-block."""
    first, second = 1, 3
    ndm = int(rng.integers(3, 6))
    shift = int(rng.integers(0, 3))
    cfg = {"shift": shift, "thresh": int(rng.integers(5, 8)) * 256, "warmup": 2, "ndm": ndm,
           "insts": [first, second], "blocks": 8}
    kill_block = int(rng.integers(4, 6))
    stale_dm = int(rng.integers(1, ndm))
    if seed in (5, 7):
        # Whole DMs are stale, and the DM before them still has events queued
        stale_row, stale_part = 0, 0
    elif seed == 8:
        # The stale job's block end then reaches a DM already started
        stale_dm, stale_row, stale_part = ndm - 1, int(rng.integers(1, 3)), int(rng.integers(0, 4))
    else:
        stale_row = int(rng.integers(1 if seed == 6 else 0, 4))
        stale_part = int(rng.integers(0, 4))
    restart_at_stale = seed in (5, 8)
    new_blocks = 4
    change = {"inst": second, "block": 3, "dm": 1, "row": 2, "part": 1,
              "ndm": ndm, "dm0": 1, "thresh": 256, "shift": (shift + 1) % 3, "warmup": 1}
    cfg.update({"kill_block": kill_block, "stale": [stale_dm, stale_row, stale_part], "new_ndm": stale_dm,
                "restart_at_stale": restart_at_stale, "change": change})
    print(f"gen: stale point of instance {first} at block {kill_block} DM {stale_dm} row {stale_row} "
          f"part {stale_part}, restart {'at once' if restart_at_stale else 'later'}, new DM count {stale_dm}")

    # Blocks of each instance in drain order: (segment, block, DM count, stale point, clean)
    plan = {first: [], second: []}
    for block in range(kill_block + 1):
        stale = (stale_dm, stale_row, stale_part) if block == kill_block else None
        plan[first].append((0, block, ndm, stale, 2 <= block < kill_block - 1))
    for block in range(new_blocks):
        plan[first].append((1, block, stale_dm, None, block >= 2))
    for block in range(8):
        # The commit in block 3 reaches block 5 first, because block 4 was started before it
        clean = 2 <= block <= 4 or block >= 6
        plan[second].append((0, block, ndm, None, clean))

    sigma = {inst: float(rng.uniform(20, 200)) * (1 << shift) for inst in plan}
    offset = {inst: float(rng.uniform(-500, 500)) for inst in plan}
    beats = []
    actions = []
    pulses = []
    first_beat = {}
    rounds = max(len(blocks) for blocks in plan.values())
    for index in range(rounds):
        for inst in (first, second):
            if index >= len(plan[inst]):
                continue
            segment, block, count, stale, clean = plan[inst][index]
            if stale is not None:
                # A pulse in the last row, which is always stale, must make no peak
                data, _ = block_series(rng, count, sigma[inst], offset[inst], True, earliest=192)
                pulse = None
            else:
                data, pulse = block_series(rng, count, sigma[inst], offset[inst], True if clean else None)
            if pulse is not None:
                dm0, start, width, snr = pulse
                pulses.append((inst, segment, dm0, block * 256 + start, width, snr))
            first_beat[(inst, segment, block)] = len(beats)
            if inst == first and segment == 1 and block == 0 and not restart_at_stale:
                actions.append([len(beats), RESTART, first, 0, 0, 0, 0, 0])
            segment_blocks = sum(1 for entry in plan[inst] if entry[0] == segment)
            block_starts(actions, len(beats), inst, block, segment_blocks)
            if inst == first and segment == 0 and block == kill_block and seed == 6:
                actions.append([len(beats), READ_FAULT, first, stale_dm, 0, 0, 0, 0])
            if inst == second and block == 2 and seed == 7:
                actions.append([len(beats), READ_FAULT, second, 1, 0, 0, 0, 0])
            values = np.clip(np.round(data), -(1 << 19), (1 << 19) - 1).astype(int)
            for dm in range(count):
                for row in range(4):
                    for part in range(4):
                        is_stale = stale is not None and (dm, row, part) >= stale
                        if is_stale and (dm, row, part) == stale and restart_at_stale:
                            actions.append([len(beats), RESTART, first, 0, 0, 0, 0, 0])
                        if inst == first and segment == 0 and block == kill_block and seed == 6 and \
                                (dm, row, part) == (stale_dm - 1, 3, 3):
                            actions.append([len(beats), WRITE_FAULT, first, stale_dm - 1, 0, 0, 0, 0])
                        if inst == first and segment == 0 and restart_at_stale and \
                                (block, dm, row, part) == (kill_block - 2, 0, 2, 0):
                            # Every row of the stale block then peaks, so events queue at the restart.
                            # The commit lands before the engine starts that block.
                            actions.append([len(beats), CONFIG, first, ndm, 0, 256, shift, cfg["warmup"]])
                        if inst == change["inst"] and (block, dm, row, part) == (change["block"], change["dm"],
                                                                                 change["row"], change["part"]):
                            actions.append([len(beats), CONFIG, inst, change["ndm"], change["dm0"],
                                            change["thresh"], change["shift"], change["warmup"]])
                        chunk = values[dm, 64 * row + 16 * part:64 * row + 16 * part + 16]
                        last_dm = int(row == 3 and part == 3)
                        last_block = int(last_dm and dm == count - 1)
                        beats.append([inst, block, dm, row, part, last_dm, last_block, int(is_stale), 0] +
                                     list(chunk))
    actions.sort(key=lambda action: action[0])
    cfg["first_beat"] = {f"{inst} {segment} {block}": value for (inst, segment, block), value in first_beat.items()}
    return cfg, beats, pulses, actions


def main():
    outdir = Path(sys.argv[1])
    seed = int(sys.argv[2])
    outdir.mkdir(parents=True, exist_ok=True)
    if seed <= 4:
        cfg, beats, pulses, actions = steady(np.random.default_rng(500 + seed), seed)
    elif seed == 9:
        cfg, beats, pulses, actions = throughput(np.random.default_rng(900))
    elif seed == 10:
        cfg, beats, pulses, actions = blank_start(np.random.default_rng(1000))
    elif seed == 11:
        cfg, beats, pulses, actions = tree_sweeps(np.random.default_rng(1100))
    elif seed == 12:
        cfg, beats, pulses, actions = tree_restart(np.random.default_rng(1200))
    elif seed == 13:
        cfg, beats, pulses, actions = wide_shifts(np.random.default_rng(1300))
    else:
        cfg, beats, pulses, actions = scenario(np.random.default_rng(700 + seed), seed)
    cfg["seed"] = seed
    print(f"gen: boxcar seed {seed}, instances {cfg['insts']}, {cfg['ndm']} DMs, shift {cfg['shift']}")

    with open(outdir / "boxcar_drain.txt", "w") as handle:
        for beat in beats:
            handle.write(" ".join(str(int(value)) for value in beat) + "\n")
    with open(outdir / "boxcar_actions.txt", "w") as handle:
        for action in actions:
            handle.write(" ".join(str(int(value)) for value in action) + "\n")
    with open(outdir / "boxcar_cfg.txt", "w") as handle:
        handle.write(f"{cfg['shift']} {cfg['thresh']} {cfg['warmup']} {len(beats)} {cfg['ndm']} {len(actions)} "
                     f"{cfg.get('burst', 0)}\n")
    (outdir / "boxcar_cfg.json").write_text(json.dumps(cfg))
    (outdir / "boxcar_actions.json").write_text(json.dumps(actions))
    (outdir / "boxcar_pulses.json").write_text(json.dumps(pulses))
    print(f"gen: {len(beats)} drain beats, {len(pulses)} pulses, {len(actions)} actions")


if __name__ == "__main__":
    main()
