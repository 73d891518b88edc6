#!/usr/bin/env python3
"""Plans, streams, memory and leaf samples for the tree executor test."""

import json
import sys
from pathlib import Path

import numpy as np

from cor_model import search, tree, tree_exec, tree_plan

NUM_INST = 4
BLOCK = 256
SLOT_BYTES = tree.SLOT_BYTES
BEAT_BYTES = 64
LEAF_WORD_SAMPLES = 64
SK_WINDOW_WORDS = 16
MAX_LEAF_CHANNELS = 1024
PLAN_OFFSET = 0x30FC0
PLAN_SPACING = 0x10000
STATE_OFFSET = 0x200000
WINDOW_BYTES = 1 << 24

# Memory timing of each seed: read latency, write response latency, request
# ready, write data ready and read beat percentages, root sink ready, leaf load
# ready, window fetch delay and kill delay ranges
TIMING = {
    "random": dict(rd_lat=(20, 220), wr_lat=(20, 220), rd_ready=70, wr_ready=70, wdata_ready=80,
                   rd_beat=80, root_ready=60, leaf_ready=70, fetch=(50, 900), kill=(1, 4)),
    "long_write": dict(rd_lat=(5, 60), wr_lat=(150, 400), rd_ready=90, wr_ready=80, wdata_ready=70,
                       rd_beat=85, root_ready=50, leaf_ready=80, fetch=(50, 400), kill=(1, 4)),
    "slow_leaf": dict(rd_lat=(20, 220), wr_lat=(20, 220), rd_ready=70, wr_ready=70, wdata_ready=80,
                      rd_beat=80, root_ready=60, leaf_ready=5, fetch=(50, 900), kill=(1, 4)),
    "rate": dict(rd_lat=(100, 100), wr_lat=(100, 100), rd_ready=100, wr_ready=100, wdata_ready=100,
                 rd_beat=100, root_ready=100, leaf_ready=100, fetch=(612, 612), kill=(1, 1)),
}


def garbage_word(beat):
    """Contents of a memory beat that nothing has written, as the testbench computes it."""
    value = 0
    for k in range(16):
        x = ((beat & 0xFFFFFFFF) * 0x9E3779B1 ^ (beat >> 32) ^ (k * 0x85EBCA77)) & 0xFFFFFFFF
        x ^= x >> 15
        x = (x * 0x2C1B3C6D) & 0xFFFFFFFF
        x ^= x >> 12
        x = (x * 0x297A2D39) & 0xFFFFFFFF
        x ^= x >> 15
        value |= x << (32 * k)
    return value


def reference_plan(M, nf, sweeps):
    """Reference builder's plan on a band of f_hi / f_lo = 2.35."""
    units = search.table_entries(tree_plan.band_table(M), nf)
    return tree_plan.build_plan(units, list(sweeps))


def random_plan(rng, channels, rows, ndm, chain=False, halve_share=0.5, leaf_share=0.4, max_ring=5):
    """Valid plan whose every read is defined, with random sources, shifts and rings.

    Entry j writes row j. Source A reads a leaf or a row written earlier in
    the block. Source B reads a leaf with a shift up to 768, a row written
    earlier with any shift its ring allows, or any row (its own included) of
    earlier blocks with a shift of 256 or more. With chain set, every entry
    reads the row of the entry before it as source A, and half of them as
    source B as well.
    """
    rings = [int(rng.integers(0, max_ring + 1)) if rng.random() < 0.6 else int(rng.integers(0, 2))
             for _ in range(rows)]
    offsets = []
    slot = 0
    for ring in rings:
        slot += int(rng.integers(0, 2))
        offsets.append(slot)
        slot += 1 << ring

    def leaf_source():
        return tree.leaf(int(rng.integers(0, channels)))

    def shift_upto(limit):
        kind = rng.random()
        if kind < 0.15:
            return 0
        if kind < 0.3:
            return limit
        if kind < 0.45:
            return BLOCK * int(rng.integers(0, limit // BLOCK + 1))
        return int(rng.integers(0, limit + 1))

    def source_b(j):
        choice = rng.random()
        if choice < leaf_share or j == 0 and choice < 0.7:
            return leaf_source(), shift_upto(tree.LEAF_SHIFT_MAX)
        if choice < 0.8 and j > 0:
            i = int(rng.integers(0, j))
            return tree.row(offsets[i], rings[i]), shift_upto(BLOCK * ((1 << rings[i]) - 1))
        older = [i for i in range(rows) if rings[i] > 0]
        if not older:
            return leaf_source(), shift_upto(tree.LEAF_SHIFT_MAX)
        i = int(rng.choice(older))
        limit = BLOCK * ((1 << rings[i]) - 1)
        return tree.row(offsets[i], rings[i]), int(rng.integers(BLOCK, limit + 1))

    def source_a(j):
        if j == 0 or rng.random() < leaf_share:
            return leaf_source()
        i = int(rng.integers(0, j))
        return tree.row(offsets[i], rings[i])

    entries = []
    for j in range(rows):
        a = source_a(j)
        b, shift = source_b(j)
        if chain and j > 0:
            a = tree.row(offsets[j - 1], rings[j - 1])
            if rng.random() < 0.5:
                b = tree.row(offsets[j - 1], rings[j - 1])
                shift = shift_upto(BLOCK * ((1 << rings[j - 1]) - 1))
        entries.append(tree.Entry(a, b, shift, halve=bool(rng.random() < halve_share), row=offsets[j],
                                  ring=rings[j]))
    for d in range(ndm):
        a = source_a(rows)
        b, shift = source_b(rows)
        entries.append(tree.Entry(a, b, shift, halve=bool(rng.random() < halve_share), root=True,
                                  sweep=int(rng.integers(0, tree.SWEEP_MAX + 1))))
    return entries


def level_plan(rng, channels, levels, per_level, ndm, halve_share=0.0):
    """Plan of rows in levels, each level summing rows of the level below.

    Level 0 sums leaves. Half of the other entries read the same row as both
    sources, so a sum without halving doubles and saturates within about ten
    levels. A level's rows are written a level's worth of entries before they
    are read.
    """
    rows = levels * per_level
    rings = [int(rng.integers(0, 4)) for _ in range(rows)]
    offsets = []
    slot = 0
    for ring in rings:
        offsets.append(slot)
        slot += 1 << ring

    def below(j):
        level = j // per_level
        i = (level - 1) * per_level + int(rng.integers(0, per_level))
        return i

    def sources(j, level):
        if level == 0:
            b = tree.leaf(int(rng.integers(0, channels)))
            return tree.leaf(int(rng.integers(0, channels))), b, int(rng.integers(0, tree.LEAF_SHIFT_MAX + 1))
        i = below(j)
        if rng.random() < 0.5:
            return tree.row(offsets[i], rings[i]), tree.row(offsets[i], rings[i]), 0
        k = below(j)
        shift = int(rng.integers(0, BLOCK * ((1 << rings[k]) - 1) + 1))
        return tree.row(offsets[i], rings[i]), tree.row(offsets[k], rings[k]), shift

    entries = []
    for j in range(rows):
        a, b, shift = sources(j, j // per_level)
        entries.append(tree.Entry(a, b, shift, halve=bool(rng.random() < halve_share), row=offsets[j],
                                  ring=rings[j]))
    for _ in range(ndm):
        a, b, shift = sources(rows, levels)
        entries.append(tree.Entry(a, b, shift, halve=bool(rng.random() < halve_share), root=True,
                                  sweep=int(rng.integers(0, tree.SWEEP_MAX + 1))))
    return entries


def break_entry(entries, index, rules, ndm, channels, rng):
    """Copy of a plan with entry index changed to break each of the given rules."""
    entries = list(entries)
    entry = entries[index]
    count = len(entries)
    first_root = count - ndm
    a, b, shift = entry.a, entry.b, entry.shift
    root, row, ring, sweep = entry.root, entry.row, entry.ring, entry.sweep
    if tree.RULE_ROOT in rules and index < first_root:
        root = True
    for rule in sorted(rules, key=lambda r: r == tree.RULE_ROOT):
        if rule == tree.RULE_LEAF_CHANNEL:
            channel = int(rng.integers(channels, 1 << tree.CHANNEL_W))
            if rng.random() < 0.5:
                a = tree.leaf(channel)
            else:
                b = tree.leaf(channel)
                shift = min(shift, tree.LEAF_SHIFT_MAX)
        elif rule == tree.RULE_LEAF_SHIFT:
            if b.is_row:
                b = tree.leaf(int(rng.integers(0, channels)))
            shift = int(rng.integers(tree.LEAF_SHIFT_MAX + 1, tree.SHIFT_MAX + 1))
        elif rule == tree.RULE_ROW_SHIFT:
            ring_b = int(rng.integers(0, 4))
            b = tree.row(b.index if b.is_row else 3, ring_b)
            shift = int(rng.integers(BLOCK * ((1 << ring_b) - 1) + 1, tree.SHIFT_MAX + 1))
        elif rule == tree.RULE_RING:
            bad = int(rng.integers(tree.RING_LOG2_MAX + 1, 8))
            # Keep source B for rules 2 and 3, and the destination only for a non-root entry
            places = [0] + ([1] if not {2, 3} & set(rules) else []) + ([2] if not root else [])
            where = int(rng.choice(places))
            if where == 0:
                a = tree.row(a.index if a.is_row else 5, bad)
            elif where == 1:
                b = tree.row(b.index if b.is_row else 5, bad)
                shift = min(shift, BLOCK)
            else:
                ring = bad
        elif rule == tree.RULE_ROOT:
            if index < first_root:
                root = True
                sweep = int(rng.integers(0, tree.SWEEP_MAX + 1))
            else:
                root = False
                row = 7
                ring = 0
    entries[index] = tree.Entry(a, b, shift, halve=entry.halve, root=root, row=row if not root else 0,
                                ring=ring if not root else 0, sweep=sweep if root else 0)
    return entries


def leaf_stream(rng, channels, samples):
    """Normalized samples s_c(t), (T, C) int8."""
    return rng.integers(-128, 128, size=(samples, channels), dtype=np.int64)


def sk_flags(rng, sk_code, samples, channels, share):
    """Flags per SK window and channel, (windows, C)."""
    windows = -(-samples // (BLOCK << sk_code))
    flags = rng.random((windows, channels)) < share
    return flags


def scenario(seed, rng):
    """Timing, plans and streams of one seed.

    A stream runs one plan on one instance from block 0. Streams of one
    instance run in list order, each after the one before has ended, been
    killed or been cut by the reset. kill_job kills the stream kill_offset
    clocks after the grant of its job of that number (from 1), or with
    kill_leaf set at the first clock from then on in which a leaf load of the
    instance waits, so that the load is withdrawn. limit_job is
    the job (from 1) that runs into the four-times limit. err_job gives
    a read error on the instance's first read beat 20 clocks or more after
    the grant of that job, and werr_job an error response to its first row
    write answered 20 clocks or more after the grant of that job. charge_job sets that job's nominal charge to
    charge_value. after_reset streams start in the first clock after the
    reset. A window below the full size refuses the stream's first burst
    past it, a row write or, with refused_read set, a state row read.
    """
    plans = []
    streams = []
    leaf_channels = [16] * NUM_INST
    sk = [0] * NUM_INST
    global_cfg = {"reset_grant": 0, "reset_offset": 0, "reset_len": 0, "rate": 0}

    def add_plan(entries, channels, ndm, name):
        plans.append({"entries": entries, "channels": channels, "ndm": ndm, "name": name})
        return len(plans) - 1

    def add_stream(inst, plan, blocks, **extra):
        stream = {"inst": inst, "plan": plan, "blocks": blocks, "kill_job": 0, "kill_offset": 0,
                  "start_delay": 0, "after_reset": 0, "charge_job": 0, "charge_value": 0, "err_job": 0,
                  "werr_job": 0, "kill_leaf": 0,
                  "limit_job": 0, "refused_read": 0,
                  "window": WINDOW_BYTES}
        stream.update(extra)
        streams.append(stream)
        leaf_channels[inst] = max(leaf_channels[inst], plans[plan]["channels"])
        return len(streams) - 1

    timing = "random"
    if seed == 1:
        # Reference plan beside a random plan of one 16-channel block
        sk[0], sk[2] = 0, 1
        ref = reference_plan(1024, 16, range(0, 256, 4))
        add_stream(0, add_plan(ref.entries, ref.channels, ref.ndm, "reference C 64 sweeps 0..252"), 3)
        add_stream(2, add_plan(random_plan(rng, 16, 150, 24), 16, 24, "random C 16"), 4)
    elif seed == 2:
        # Chained rows under long write latency, and a saturating random plan
        timing = "long_write"
        sk[1], sk[3] = 2, 0
        add_stream(1, add_plan(random_plan(rng, 32, 40, 8, chain=True, halve_share=0.3), 32, 8,
                               "chain C 32"), 3)
        add_stream(3, add_plan(level_plan(rng, 48, 16, 16, 40, halve_share=0.05), 48, 40,
                               "levels C 48, saturating"), 3)
    elif seed == 3:
        # Rules 1 to 5 at chosen entries, several broken at once, then a clean stream
        base = random_plan(rng, 48, 300, 24, halve_share=0.5)
        ndm = 24
        count = len(base)
        first_root = count - ndm
        cases = [
            ([1], 40), ([2], 270), ([3], 3), ([4], 180), ([4], 290),
            ([5], 100), ([5], first_root + 5), ([2, 4], 260), ([1, 5], first_root + 2), ([4, 5], 150),
            ([3, 4], 200), ([1, 2], 0),
        ]
        for n, (rules, index) in enumerate(cases):
            broken = break_entry(base, index, rules, ndm, 48, rng)
            plan = add_plan(broken, 48, ndm, f"rules {rules} at entry {index}")
            add_stream(n % NUM_INST, plan, 1, start_delay=int(rng.integers(0, 200)))
        good = add_plan(base, 48, ndm, "base of the broken plans")
        for inst in range(NUM_INST):
            add_stream(inst, good, 2 if inst < 2 else 1, start_delay=int(rng.integers(0, 100)))
        sk[0] = 1
    elif seed == 4:
        # Four-times limit on a legal plan that chains every row under its own
        # charges and on a job whose charge is set low, each instance then
        # restarted, and a refused row write followed by a restart with a
        # larger window
        ref = reference_plan(1024, 16, range(0, 64))
        plan_ref = add_plan(ref.entries, ref.channels, ref.ndm, "reference C 64")
        slow = random_plan(rng, 32, 240, 8, chain=True)
        plan_slow = add_plan(slow, 32, 8, "chain C 32 of 240 rows")
        add_stream(0, plan_slow, 2, limit_job=1)
        add_stream(0, plan_ref, 2, start_delay=30)
        add_stream(1, plan_slow, 2, charge_job=1, charge_value=40, limit_job=1)
        add_stream(1, add_plan(random_plan(rng, 32, 280, 30), 32, 30, "random C 32"), 1)
        # The window ends at the row of entry 20, which entry 21 reads, so
        # entry 20 is the first row write outside it
        chain = random_plan(rng, 32, 40, 16, chain=True)
        plan_chain = add_plan(chain, 32, 16, "chain C 32 with rows outside a small window")
        small = STATE_OFFSET + SLOT_BYTES * chain[20].row
        add_stream(2, plan_chain, 2, window=small)
        add_stream(2, plan_chain, 2, start_delay=50)
        add_stream(3, plan_ref, 4)
    elif seed == 5:
        # Kills in mid-traffic of instance 0, with instance 1 running on
        timing = "long_write"
        rand = random_plan(rng, 32, 300, 20)
        plan_rand = add_plan(rand, 32, 20, "random C 32")
        add_stream(0, plan_rand, 3, kill_job=2, kill_offset=37)
        add_stream(0, plan_rand, 3, kill_job=1, kill_offset=5)
        add_stream(0, plan_rand, 3, kill_job=4, kill_offset=0, start_delay=300)
        add_stream(0, plan_rand, 3, err_job=2)
        add_stream(0, plan_rand, 2)
        ref = reference_plan(1024, 16, range(0, 64))
        add_stream(1, add_plan(ref.entries, ref.channels, ref.ndm, "reference C 64"), 6)
        small = random_plan(rng, 16, 60, 10)
        plan_small = add_plan(small, 16, 10, "random C 16")
        add_stream(2, plan_small, 3, kill_job=2, kill_offset=120)
        add_stream(2, plan_small, 3)
    elif seed == 6:
        # Reset in mid-traffic, and a job in the first clock after it
        global_cfg.update(reset_grant=5, reset_offset=60, reset_len=3)
        ref = reference_plan(1024, 16, range(0, 64))
        plan_ref = add_plan(ref.entries, ref.channels, ref.ndm, "reference C 64")
        rand = random_plan(rng, 32, 200, 12)
        plan_rand = add_plan(rand, 32, 12, "random C 32")
        add_stream(0, plan_ref, 4)
        add_stream(2, plan_rand, 4)
        add_stream(2, plan_rand, 2, after_reset=1)
        add_stream(0, plan_ref, 2, after_reset=1)
    elif seed == 7:
        # Charge at 100 clocks of latency, reference plan C = 64, N_DM = 64
        timing = "rate"
        global_cfg["rate"] = 1
        ref = reference_plan(1024, 16, range(0, 64))
        add_stream(0, add_plan(ref.entries, ref.channels, ref.ndm, "reference C 64, N_DM 64"), 4)
    elif seed == 8:
        # Charge at 100 clocks of latency, reference plan C = 256, N_DM = 256
        timing = "rate"
        global_cfg["rate"] = 1
        ref = reference_plan(4096, 16, range(0, 256))
        add_stream(0, add_plan(ref.entries, ref.channels, ref.ndm, "reference C 256, N_DM 256"), 2)
    elif seed == 9:
        # A state row read outside the window before any write outside it.
        # Entry 0 writes slot 0 of a row of two slots, the window ends after
        # that slot, and entry 1 reads the row shifted by 100, which reaches
        # its slot of the block before, slot 1. The instance then restarts
        # with the full window while another instance runs. A third instance
        # gets an error response to a row write of its second job and
        # restarts.
        rows = [
            tree.Entry(tree.leaf(0), tree.leaf(1), 0, row=0, ring=1),
            tree.Entry(tree.row(0, 1), tree.row(0, 1), 100, halve=True, row=2, ring=0),
            tree.Entry(tree.row(2, 0), tree.leaf(2), 0, root=True, sweep=0),
        ]
        plan_read = add_plan(rows, 16, 1, "row read outside a window of one slot")
        add_stream(0, plan_read, 2, window=STATE_OFFSET + SLOT_BYTES, refused_read=1)
        add_stream(0, plan_read, 3, start_delay=50)
        add_stream(1, add_plan(random_plan(rng, 16, 60, 10), 16, 10, "random C 16"), 3)
        plan_werr = add_plan(random_plan(rng, 32, 300, 20), 32, 20, "random C 32")
        add_stream(2, plan_werr, 2, werr_job=2)
        add_stream(2, plan_werr, 2, start_delay=40)
    elif seed == 10:
        # Kills while a leaf load waits. Leaf loads are taken in one clock of
        # twenty, so a load waits at almost every kill. Both instances then
        # run again in full.
        timing = "slow_leaf"
        ref = reference_plan(1024, 16, range(0, 64))
        plan_ref = add_plan(ref.entries, ref.channels, ref.ndm, "reference C 64")
        add_stream(0, plan_ref, 2, kill_job=1, kill_leaf=1)
        add_stream(0, plan_ref, 2, start_delay=50)
        plan_rand = add_plan(random_plan(rng, 48, 120, 12), 48, 12, "random C 48")
        add_stream(2, plan_rand, 2, kill_job=2, kill_leaf=1)
        add_stream(2, plan_rand, 2, start_delay=20)
    elif seed == 11:
        # Charge at 100 clocks of latency, reference plan C = 1,024, N_DM = 2,048.
        # Its state area runs past the window of the other seeds, so the
        # window is widened to hold it whole
        timing = "rate"
        global_cfg["rate"] = 1
        ref = reference_plan(1024, 1, range(0, 2048))
        window = STATE_OFFSET + tree.ceil_div(ref.state_bytes, 1 << 20) * (1 << 20)
        add_stream(0, add_plan(ref.entries, ref.channels, ref.ndm, "reference C 1024, N_DM 2048"), 3,
                   window=max(WINDOW_BYTES, window))
    else:
        raise SystemExit(f"gen: no scenario for seed {seed}")
    return timing, global_cfg, plans, streams, leaf_channels, sk


def main():
    outdir = Path(sys.argv[1])
    seed = int(sys.argv[2])
    outdir.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(4100 + seed)
    timing_name, global_cfg, plans, streams, leaf_channels, sk = scenario(seed, rng)
    timing = TIMING[timing_name]

    # Plans: check what the model says of each
    for index, plan in enumerate(plans):
        entries = plan["entries"]
        plan["count"] = len(entries)
        plan["fault"] = tree.check_plan(entries, plan["ndm"], plan["channels"])
        plan["jobs"] = [(job.first, job.count, job.roots, job.nominal)
                        for job in tree.split_jobs(len(entries), plan["ndm"])]
        plan["slots"] = max([e.row + (1 << min(e.ring, 5)) for e in entries if not e.root] +
                            [s.index + (1 << min(s.ring, 5)) for e in entries for s in (e.a, e.b) if s.is_row])
        if plan["fault"] is None:
            # Every read of a valid plan must be defined, over more blocks than the longest ring
            probe = np.zeros((BLOCK * 40, plan["channels"]), dtype=np.int64)
            tree_exec.execute(entries, plan["channels"], plan["ndm"], probe, 34)
        (outdir / f"plan{index}.bin").write_bytes(tree.encode_plan(entries))
        print(f"gen: plan {index} ({plan['name']}): C {plan['channels']}, N_DM {plan['ndm']}, "
              f"R {plan['count']}, {len(plan['jobs'])} jobs per block, {plan['slots']} slots, "
              f"fault {plan['fault']}")

    # Leaf samples and SK flags of each instance, enough for every stream's blocks
    samples = {}
    flags = {}
    leaf_lines = []
    sk_lines = []
    leaf_base = [0] * NUM_INST
    leaf_len = [0] * NUM_INST
    word = 0
    for inst in range(NUM_INST):
        blocks = max([s["blocks"] for s in streams if s["inst"] == inst], default=1)
        length = BLOCK * (blocks + 1)
        channels = leaf_channels[inst]
        values = leaf_stream(rng, channels, length)
        flag = sk_flags(rng, sk[inst], length, channels, 0.12)
        samples[inst] = values
        flags[inst] = flag
        np.save(outdir / f"leaf{inst}.npy", values)
        np.save(outdir / f"sk{inst}.npy", flag)
        leaf_base[inst] = word
        leaf_len[inst] = length
        raw = values.astype(np.int8).view(np.uint8)
        for c in range(channels):
            for w in range(length // LEAF_WORD_SAMPLES):
                chunk = raw[w * LEAF_WORD_SAMPLES:(w + 1) * LEAF_WORD_SAMPLES, c]
                leaf_lines.append(bytes(chunk[::-1]).hex())
                word += 1
        for w in range(SK_WINDOW_WORDS):
            bits = 0
            if w < flag.shape[0]:
                for c in range(channels):
                    bits |= int(flag[w, c]) << c
            sk_lines.append(f"{bits:0{MAX_LEAF_CHANNELS // 4}x}")

    # Stream placement: each instance's window at its own base
    mem_lines = []
    placed = set()
    for number, stream in enumerate(streams):
        inst = stream["inst"]
        plan = plans[stream["plan"]]
        base = (inst + 1) << 32
        stream["base"] = base
        stream["plan_addr"] = base + PLAN_OFFSET + PLAN_SPACING * stream["plan"]
        stream["state_addr"] = base + STATE_OFFSET
        stream["channels"] = plan["channels"]
        stream["sk_code"] = sk[inst]
        key = (stream["plan_addr"], stream["plan"])
        if key not in placed:
            placed.add(key)
            image = (outdir / f"plan{stream['plan']}.bin").read_bytes()
            image += bytes(-len(image) % BEAT_BYTES)
            for beat in range(len(image) // BEAT_BYTES):
                data = image[beat * BEAT_BYTES:(beat + 1) * BEAT_BYTES]
                mem_lines.append(f"{(stream['plan_addr'] >> 6) + beat:x} {data[::-1].hex()}")
        print(f"gen: stream {number}: instance {inst}, plan {stream['plan']}, {stream['blocks']} blocks, "
              f"window {stream['window']:#x}, kill after job {stream['kill_job']} + {stream['kill_offset']}"
              f"{' at a waiting leaf load' if stream['kill_leaf'] else ''}, "
              f"read error after job {stream['err_job']}, write error after job {stream['werr_job']}, "
              f"charge of job {stream['charge_job']} "
              f"set to {stream['charge_value']}, after reset {stream['after_reset']}")
    addrs = [int(line.split()[0], 16) for line in mem_lines]
    if len(addrs) != len(set(addrs)):
        raise SystemExit("gen: two plans overlap in memory")

    # Configuration for the testbench
    lines = [" ".join(str(v) for v in (
        *timing["rd_lat"], *timing["wr_lat"], timing["rd_ready"], timing["wr_ready"], timing["wdata_ready"],
        timing["rd_beat"], timing["root_ready"], timing["leaf_ready"], *timing["fetch"], *timing["kill"],
        global_cfg["reset_grant"], global_cfg["reset_offset"], global_cfg["reset_len"], global_cfg["rate"]))]
    lines.append(f"{len(plans)} {len(streams)} {len(mem_lines)}")
    for inst in range(NUM_INST):
        lines.append(f"{leaf_base[inst]} {leaf_len[inst]} {leaf_channels[inst]}")
    for index, plan in enumerate(plans):
        lines.append(f"{plan['channels']} {plan['ndm']} {plan['count']} {len(plan['jobs'])} {plan['slots']}")
        for first, count, roots, nominal in plan["jobs"]:
            first_trial = max(0, first - (plan["count"] - plan["ndm"]))
            lines.append(f"{first} {count} {roots} {first_trial} {nominal}")
    for stream in streams:
        lines.append(" ".join(str(stream[k]) for k in (
            "inst", "plan", "blocks", "base", "plan_addr", "state_addr", "window", "sk_code", "kill_job",
            "kill_offset", "start_delay", "after_reset", "charge_job", "charge_value", "err_job",
            "werr_job", "kill_leaf")))
    (outdir / "config.txt").write_text("\n".join(lines) + "\n")
    (outdir / "mem.txt").write_text("\n".join(mem_lines) + "\n")
    (outdir / "leaf.hex").write_text("\n".join(leaf_lines) + "\n")
    (outdir / "sk.hex").write_text("\n".join(sk_lines) + "\n")
    for plan in plans:
        del plan["entries"]
    (outdir / "scenario.json").write_text(json.dumps({
        "seed": seed, "timing": timing_name, "global": global_cfg, "plans": plans, "streams": streams,
        "sk": sk, "leaf_channels": leaf_channels}, indent=1))
    print(f"gen: seed {seed}, {timing_name} timing, {len(plans)} plans, {len(streams)} streams, "
          f"{len(leaf_lines)} leaf words")


if __name__ == "__main__":
    main()
