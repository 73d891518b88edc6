"""Tree dedispersion model tests."""

import copy
import sys
import time

import numpy as np
from common import Checks

from cor_model import search, search_pulse, search_sched, tree, tree_exec, tree_plan

# Reference sizes, with the entry count of a full table that holds every
# delay between the band edges of every node, (log2 C - 1)(N_DM - 1) + C - 2 + N_DM
REFERENCE = ((256, 1024, 8439), (1024, 2048, 21493), (4096, 2048, 28659))
TARGET_SNR = 10.0
MAX_LOSS = 0.05

# Worst and RMS error in samples of a reference plan's channel delays against round(sweep u(c)), by split rule
MAX_DELAY_ERROR = {"level": 3, "path": 2}
MAX_DELAY_RMS = {"level": 0.7, "path": 0.6}

# Plans of the testbenches as (M, N_f, N_DM, sweep step), on the channelizer's delay table
TEST_PLANS = ((1024, 8, 192, 1), (1024, 8, 128, 2), (1024, 16, 96, 4), (1024, 8, 48, 8), (512, 4, 48, 8),
              (256, 2, 48, 8), (256, 1, 32, 8), (256, 4, 256, 1), (256, 8, 320, 1), (256, 8, 56, 5),
              (256, 4, 1024, 1), (256, 16, 256, 1), (256, 2, 256, 1), (256, 8, 128, 1), (256, 16, 64, 1),
              (4096, 16, 256, 1), (4096, 16, 512, 1), (1024, 16, 64, 4), (1024, 16, 64, 1))


def test_encoding(checks, rng):
    # Pack a row entry and a root entry by hand from the bit tables
    row_entry = tree.Entry(tree.leaf(5), tree.row(0x12345, 3), 0x123, halve=True, row=0xABCDE, ring=5)
    row_bytes = bytes.fromhex("0a00008b46622311debc5a0000000000")
    root_entry = tree.Entry(tree.row(7, 0), tree.leaf(4095), 768, root=True, sweep=8191)
    root_bytes = bytes.fromhex("0f0000fe1f000023ff1f000000000000")
    checks.check("row entry encodes to the hand-packed bytes", tree.encode_plan([row_entry]) == row_bytes,
                 tree.encode_plan([row_entry]).hex())
    checks.check("root entry encodes to the hand-packed bytes", tree.encode_plan([root_entry]) == root_bytes,
                 tree.encode_plan([root_entry]).hex())
    decoded = tree.decode_plan(row_bytes + root_bytes)
    checks.check("hand-packed bytes decode to the entries", decoded == [row_entry, root_entry])

    # Decode single fields set one at a time
    def entry_bytes(value):
        return value.to_bytes(16, "little")

    cases = [
        ("source A kind bit 0", 1 << 0, lambda e: e.a.is_row and e.a.index == 0),
        ("leaf channel in source bits 13:1", 4095 << 1, lambda e: not e.a.is_row and e.a.index == 4095),
        ("row offset in source bits 20:1", 1 | (0xFFFFF << 1), lambda e: e.a.index == 0xFFFFF and e.a.ring == 0),
        ("ring in source bits 23:21", 1 | (5 << 21), lambda e: e.a.ring == 5 and e.a.index == 0),
        ("source B from bit 24", (1 | (3 << 21)) << 24, lambda e: e.b.is_row and e.b.ring == 3),
        ("shift in bits 59:48", 4095 << 48, lambda e: e.shift == 4095 and not e.halve),
        ("halve bit 60", 1 << 60, lambda e: e.halve and e.shift == 0 and not e.root),
        ("root bit 61", 1 << 61, lambda e: e.root and not e.halve),
        ("destination row bits 83:64", 0xFFFFF << 64, lambda e: e.row == 0xFFFFF and e.ring == 0),
        ("destination ring bits 86:84", 5 << 84, lambda e: e.ring == 5 and e.row == 0),
        ("root sweep bits 76:64", (1 << 61) | (0x1FFF << 64), lambda e: e.root and e.sweep == 8191),
    ]
    for label, value, test in cases:
        entry = tree.decode_plan(entry_bytes(value))[0]
        checks.check(f"decode {label}", test(entry) and tree.encode_plan([entry]) == entry_bytes(value))

    # Round trip random entries, spare bits included
    same = True
    for _ in range(2000):
        value = int.from_bytes(rng.bytes(16), "little")
        same &= tree.encode_plan(tree.decode_plan(entry_bytes(value))) == entry_bytes(value)
    checks.check("random 128-bit entries decode and encode back unchanged", same)


def small_plan():
    """A valid plan of 4 channels and 2 trials."""
    rows = [
        tree.Entry(tree.leaf(1), tree.leaf(0), 3, row=0, ring=1),
        tree.Entry(tree.leaf(3), tree.leaf(2), 5, row=2, ring=0),
        tree.Entry(tree.row(2, 0), tree.row(0, 1), 200, root=True, sweep=9),
        tree.Entry(tree.row(2, 0), tree.row(0, 1), 256, root=True, sweep=10),
    ]
    return rows


def test_faults(checks):
    plan = small_plan()
    checks.check("the small plan has no fault", tree.check_plan(plan, 2, 4) is None)

    def broken(index, **changes):
        entries = list(plan)
        fields = dict(vars(entries[index]))
        fields.update(changes)
        entries[index] = tree.Entry(**fields)
        return entries

    cases = [
        ("rule 1 leaf channel C", broken(1, a=tree.leaf(4)), (1, 1)),
        ("rule 1 leaf B channel C", broken(0, b=tree.leaf(4)), (0, 1)),
        ("leaf channel C - 1 passes", broken(1, a=tree.leaf(3)), None),
        ("rule 2 leaf shift 769", broken(0, shift=769), (0, 2)),
        ("leaf shift 768 passes", broken(0, shift=768), None),
        ("rule 3 row shift 257 on 2 slots", broken(3, shift=257), (3, 3)),
        ("rule 3 row shift 1 on 1 slot", broken(2, b=tree.row(2, 0), shift=1), (2, 3)),
        ("row shift 0 on 1 slot passes", broken(2, b=tree.row(2, 0), shift=0), None),
        ("row shift 3,840 on 16 slots passes", broken(2, b=tree.row(0, 4), shift=3840), None),
        ("rule 4 source ring 6", broken(2, a=tree.row(2, 6)), (2, 4)),
        ("rule 4 destination ring 6", broken(1, ring=6), (1, 4)),
        ("rule 5 root bit before R - N_DM", broken(1, root=True, sweep=0), (1, 5)),
        ("rule 5 root bit clear in a root entry", broken(3, root=False, row=4, ring=0), (3, 5)),
        ("rules 2 and 4 report 2", broken(0, shift=800, ring=7), (0, 2)),
        ("rules 1 and 5 report 1", broken(1, a=tree.leaf(9), root=True), (1, 1)),
        ("rules 3 and 5 report 3", broken(3, shift=300, root=False), (3, 3)),
        ("rule 4 with a shift past the ring reports 4", broken(2, b=tree.row(0, 7), shift=4095), (2, 4)),
        ("the first faulting entry is reported", broken(2, a=tree.leaf(7)), (2, 1)),
    ]
    for label, entries, expect in cases:
        got = tree.check_plan(entries, 2, 4)
        checks.check(f"plan fault: {label}", got == expect, f"got {got}")
    two = broken(3, shift=300)
    two[1] = tree.Entry(tree.leaf(1), tree.leaf(0), 900, row=2)
    got = tree.check_plan(two, 2, 4)
    checks.check("an earlier entry's higher rule wins over a later entry's lower one", got == (1, 2), f"got {got}")

    # Stop the executor at a fault
    run = tree_exec.execute(broken(3, shift=300), 4, 2, np.zeros((512, 4), dtype=np.int64), 1)
    checks.check("the executor reports a faulting plan and forms no roots", run.fault == (3, 3) and run.roots.size == 0)


def random_plan(rng, channels, ndm, rows, chain=9):
    """A plan that keeps the rules, with reads of later rows one block back.

    The first chain rows each add the row before to itself, so that large
    leaves saturate.
    """
    drafts = []
    for index in range(rows + ndm):
        written = list(range(min(index, rows)))
        later = list(range(index + 1, rows))
        if 0 < index < chain:
            drafts.append((("row", index - 1), ("row", index - 1), int(rng.integers(0, 256)), False))
            continue

        # Pick source A from a leaf or an earlier row, often the last one so that sums grow
        if written and rng.random() < 0.6:
            a = ("row", written[-1])
        elif written and rng.random() < 0.6:
            a = ("row", int(rng.choice(written)))
        else:
            a = ("leaf", int(rng.integers(0, channels)))

        # Pick source B, shifted
        pick = rng.random()
        if written and pick < 0.6:
            b = ("row", int(rng.choice(written[-2:])))
            shift = int(rng.integers(0, 4096)) if rng.random() < 0.5 else int(rng.integers(0, 300))
        elif later and pick < 0.75:
            b = ("row", int(rng.choice(later)))
            shift = int(rng.integers(256, 4096))
        else:
            b = ("leaf", int(rng.integers(0, channels)))
            shift = int(rng.integers(0, 769))
        drafts.append((a, b, shift, bool(rng.random() < 0.25)))

    # Size every ring for its reads, with gaps between rows
    reach = [0] * rows
    for a, b, shift, _ in drafts:
        if b[0] == "row":
            reach[b[1]] = max(reach[b[1]], shift)
    rings = [max(0, tree.ceil_div(value, 256).bit_length()) for value in reach]
    offsets = []
    slot = int(rng.integers(0, 4))
    for ring in rings:
        offsets.append(slot)
        slot += (1 << ring) + int(rng.integers(0, 3))

    def source(item):
        if item[0] == "leaf":
            return tree.leaf(item[1])
        return tree.row(offsets[item[1]], rings[item[1]])

    entries = []
    for index, (a, b, shift, halve) in enumerate(drafts):
        if index < rows:
            entries.append(tree.Entry(source(a), source(b), shift, halve, row=offsets[index], ring=rings[index]))
        else:
            entries.append(tree.Entry(source(a), source(b), shift, halve, root=True, sweep=index))
    return entries


def loop_execute(entries, ndm, samples, blocks):
    """Per-sample execution with unbounded row memory keyed by (row, sample)."""
    values = {}
    saturated = 0
    first_root = len(entries) - ndm
    roots = np.zeros((blocks, ndm, 256), dtype=np.int64)

    def value(source, u):
        if u < 0:
            return 0
        if source.is_row:
            return values[(source.index, u)]
        return int(samples[u, source.index])

    for block in range(blocks):
        for index, entry in enumerate(entries):
            for t in range(256 * block, 256 * block + 256):
                total = value(entry.a, t) + value(entry.b, t - entry.shift)
                if entry.halve:
                    total = (total + 1) // 2
                if total > 32767 or total < -32768:
                    saturated += 1
                    total = min(max(total, -32768), 32767)
                if entry.root:
                    roots[block, index - first_root, t - 256 * block] = total
                else:
                    values[(entry.row, t)] = total
    return roots, saturated, values


def test_executor(checks, rng):
    channels, ndm, rows, blocks = 8, 4, 24, 20
    started = time.time()
    for seed in range(3):
        entries = random_plan(rng, channels, ndm, rows)
        samples = rng.integers(-128, 128, size=(256 * blocks, channels))
        if seed < 2:
            samples = (1 - 2 * seed) * (np.abs(samples) // 4 + 95)
        sk_zero = np.zeros(samples.shape, dtype=bool)
        sk_zero[256:512, 2] = True
        sk_zero[1024:1280, 5] = True
        leaves = np.where(sk_zero, 0, samples)
        expect, saturated, values = loop_execute(entries, ndm, leaves, blocks)
        image_block = 17
        run = tree_exec.execute(entries, channels, ndm, samples, blocks, sk_zero=sk_zero, image_block=image_block)
        checks.check(f"random plan {seed}: roots equal the per-sample loop", np.array_equal(run.roots, expect))
        checks.check(f"random plan {seed}: saturation count equals the loop's", run.saturated == saturated
                     and (saturated > 0 or seed == 2), f"{saturated} clamped samples")

        # Read back every live slot at its address
        flat = np.frombuffer(run.image, dtype="<i2")
        good = True
        for entry in entries[:rows]:
            slots = 1 << entry.ring
            for k in range(max(0, image_block - slots + 1), image_block + 1):
                address = 512 * (entry.row + k % slots)
                for t in range(256 * k, 256 * k + 256, 37):
                    good &= int(flat[(address + 2 * (t % 256)) // 2]) == values[(entry.row, t)]
        checks.check(f"random plan {seed}: state image holds each row's slots at 512 (r + b mod L)", good)
    print(f"[tree] random plans took {time.time() - started:.1f} s", flush=True)

    # Take float sums without rounding
    entries = random_plan(rng, channels, ndm, rows)
    samples = rng.integers(-4, 4, size=(256 * 6, channels))
    run_int = tree_exec.execute(entries, channels, ndm, samples, 6)
    run_float = tree_exec.execute(entries, channels, ndm, samples.astype(float), 6, integer=False)
    halved = any(entry.halve for entry in entries)
    checks.check("float run matches the integer run within halving rounding", halved
                 and np.abs(run_float.roots - run_int.roots).max() <= len(entries) and run_int.saturated == 0)
    whole = [tree.Entry(**{**vars(entry), "halve": False}) for entry in entries]
    run_int = tree_exec.execute(whole, channels, ndm, samples, 6)
    run_float = tree_exec.execute(whole, channels, ndm, samples.astype(float), 6, integer=False)
    checks.check("float run equals the integer run without halving", run_int.saturated == 0
                 and np.array_equal(run_float.roots, run_int.roots))

    # Reject reads the specification leaves free
    zero = np.zeros((1024, 4), dtype=np.int64)
    cases = [
        ("a row read before its write in the block", [
            tree.Entry(tree.row(0, 0), tree.leaf(0), 0, row=1),
            tree.Entry(tree.leaf(1), tree.leaf(2), 0, row=0),
            tree.Entry(tree.row(1, 0), tree.leaf(3), 0, root=True)]),
        ("a row that no entry writes", [
            tree.Entry(tree.leaf(1), tree.leaf(2), 0, row=0),
            tree.Entry(tree.row(0, 0), tree.row(5, 1), 10, root=True)]),
        ("a slot written twice in a block", [
            tree.Entry(tree.leaf(1), tree.leaf(2), 0, row=0),
            tree.Entry(tree.leaf(1), tree.leaf(3), 0, row=0),
            tree.Entry(tree.row(0, 0), tree.leaf(3), 0, root=True)]),
        ("a row read with another ring length", [
            tree.Entry(tree.leaf(1), tree.leaf(2), 0, row=0, ring=1),
            tree.Entry(tree.leaf(0), tree.row(0, 0), 0, root=True)]),
    ]
    for label, entries, in cases:
        try:
            tree_exec.execute(entries, 4, 1, zero, 3)
            rejected = False
        except tree_exec.UndefinedRead as error:
            rejected = True
            print(f"[tree] rejected: {error}", flush=True)
        checks.check(f"strict executor rejects {label}", rejected)


def ancestry(plan):
    """Checks of the builder's plan that do not use the builder's internals."""
    entries = plan.entries
    first_root = plan.count - plan.ndm
    writer = {}
    problems = []
    readers = {}
    for index, entry in enumerate(entries[:first_root]):
        key = (entry.row, entry.ring)
        if key in writer:
            problems.append(f"row {key} written twice")
        writer[key] = index
    spans = sorted((entry.row, entry.row + (1 << entry.ring)) for entry in entries[:first_root])
    if any(end > start for (_, end), (start, _) in zip(spans, spans[1:])):
        problems.append("row slots overlap")
    for index, entry in enumerate(entries):
        for which, source in (("A", entry.a), ("B", entry.b)):
            if not source.is_row:
                continue
            key = (source.index, source.ring)
            if writer.get(key, len(entries)) >= index:
                problems.append(f"entry {index} reads row {key} before it is written")
            shift = entry.shift if which == "B" else 0
            readers[key] = max(readers.get(key, -1), shift)
    for key in writer:
        if key not in readers:
            problems.append(f"row {key} is never read")
        elif key[1] and tree.ceil_div(readers[key], 256) + 1 <= 1 << (key[1] - 1):
            problems.append(f"row {key} has more slots than its reads need")
    sums = [(entry.a, entry.b, entry.shift, entry.halve) for entry in entries[:first_root]]
    if len(set(sums)) != len(sums):
        problems.append("two rows form the same sum")
    return problems


def row_bounds(plan):
    """Worst-case range of every row and root from signed 8-bit leaves, by the entries' own halve bits."""
    bound = {}

    def source(item):
        return bound[(item.index, item.ring)] if item.is_row else (-128, 127)

    worst = (0, 0)
    for entry in plan.entries:
        low = source(entry.a)[0] + source(entry.b)[0]
        high = source(entry.a)[1] + source(entry.b)[1]
        if entry.halve:
            low, high = (low + 1) // 2, (high + 1) // 2
        worst = (min(worst[0], low), max(worst[1], high))
        if not entry.root:
            bound[(entry.row, entry.ring)] = (low, high)
    return worst


def test_builder(checks):
    for channels, ndm, plan_count in REFERENCE:
        started = time.time()
        plan = tree_plan.plan_for(tree_plan.band_table(channels), 1, ndm)
        took = time.time() - started
        print(f"[tree] C {channels} N_DM {ndm}: {plan.count} entries per block against {plan_count} in a full "
              f"table of band-edge delays ({plan.count - plan_count:+d}), {plan.count - ndm} rows by level "
              f"{plan.level_entries}, "
              f"state area {plan.state_bytes} bytes ({plan.state_bytes / 2 ** 20:.1f} MB), "
              f"plan {plan.count * 16} bytes, h = {plan.halvings}, built in {took:.1f} s", flush=True)
        label = f"C {channels} N_DM {ndm}"
        checks.check(f"{label}: no plan fault", tree.check_plan(plan.entries, ndm, channels) is None)
        checks.check(f"{label}: roots last in trial order", all(entry.root for entry in plan.entries[-ndm:])
                     and [entry.sweep for entry in plan.entries[-ndm:]] == sorted(plan.root_sweeps()))
        problems = ancestry(plan)
        checks.check(f"{label}: rows written once, read after their write, each read, rings minimal",
                     not problems, "; ".join(problems[:3]))
        leaf_shift = max(entry.shift for entry in plan.entries if not entry.b.is_row)
        row_shift = max(entry.shift for entry in plan.entries)
        checks.check(f"{label}: leaf shifts within 768 and row shifts within 4,095",
                     leaf_shift <= 768 and row_shift <= 4095, f"largest {leaf_shift} and {row_shift}")
        low, high = row_bounds(plan)
        checks.check(f"{label}: halving keeps every row within 16 bits", low >= -32768 and high <= 32767,
                     f"worst range {low} to {high}")
        full = (channels.bit_length() - 2) * (ndm - 1) + channels - 2 + ndm
        checks.check(f"{label}: fewer entries than a full table of band-edge delays",
                     full == plan_count and ndm < plan.count <= plan_count)
        slots_end = max(entry.row + (1 << entry.ring) for entry in plan.entries if not entry.root)
        checks.check(f"{label}: state area holds every slot", slots_end == plan.state_slots)
        sweeps = plan.root_sweeps()
        bottom = (np.arange(ndm) * int(search.table_entries(tree_plan.band_table(channels), 1)[-1]) + (1 << 15)) >> 16
        checks.check(f"{label}: sweeps are the bottom channel's delays", np.array_equal(sweeps, bottom))
        units = search.table_entries(tree_plan.band_table(channels), 1)
        worst, rms = tree_plan.delay_error(plan, units)
        checks.check(f"{label}: channel delays within {MAX_DELAY_ERROR['level']} samples of round(sweep u), "
                     f"RMS within {MAX_DELAY_RMS['level']}",
                     worst <= MAX_DELAY_ERROR["level"] and rms <= MAX_DELAY_RMS["level"],
                     f"worst {worst}, RMS {rms:.3f}")

        # Build the same trials with splits picked on whole paths
        started = time.time()
        path = tree_plan.build_plan(units, list(range(ndm)), method="path")
        path_worst, path_rms = tree_plan.delay_error(path, units)
        print(f"[tree] C {channels} N_DM {ndm} on whole paths: {path.count} entries, rows by level "
              f"{path.level_entries}, state area {path.state_bytes} bytes ({path.state_bytes / 2 ** 20:.1f} MB), "
              f"h = {path.halvings}, built in {time.time() - started:.1f} s", flush=True)
        checks.check(f"{label} on whole paths: no plan fault, rows written once and read after their write",
                     tree.check_plan(path.entries, ndm, channels) is None and not ancestry(path))
        checks.check(f"{label} on whole paths: fewer entries than a full table", ndm < path.count <= plan_count)
        checks.check(f"{label} on whole paths: channel delays within {MAX_DELAY_ERROR['path']} samples, RMS "
                     f"within {MAX_DELAY_RMS['path']} and below the level rule's {rms:.3f}",
                     path_worst <= MAX_DELAY_ERROR["path"] and path_rms <= MAX_DELAY_RMS["path"] and path_rms < rms,
                     f"worst {path_worst}, RMS {path_rms:.3f}")


def test_delay_error(checks):
    # Measure the testbenches' plans by both split rules
    for M, nf, ndm, step in TEST_PLANS:
        units = search.table_entries(search.unit_table(M), nf)
        sweeps = [step * d for d in range(ndm)]
        found = {}
        for method in ("level", "path"):
            plan = tree_plan.build_plan(units, sweeps, method=method)
            found[method] = (plan.count,) + tree_plan.delay_error(plan, units)
        detail = ", ".join(f"{method} R {count} worst {worst} RMS {rms:.3f}"
                           for method, (count, worst, rms) in found.items())
        checks.check(f"M {M} N_f {nf} N_DM {ndm} step {step}: channel delays within the bounds of each rule, "
                     f"lower RMS on whole paths",
                     all(found[method][1] <= MAX_DELAY_ERROR[method] and found[method][2] <= MAX_DELAY_RMS[method]
                         for method in found) and found["path"][2] < found["level"][2], detail)

    # Check the measurement against the paths summed by the executor
    units = search.table_entries(search.unit_table(256), 4)
    plan = tree_plan.build_plan(units, list(range(24)), method="path")
    paths = tree_plan.root_paths(plan)
    agree = True
    for channel in (0, plan.channels // 3, 2 * plan.channels // 3, plan.channels - 1):
        leaves = np.zeros((4 * 256, plan.channels), dtype=np.int64)
        leaves[600, channel] = 1
        run = tree_exec.execute(plan.entries, plan.channels, plan.ndm, leaves, 4, strict=False)
        stream = np.concatenate(list(run.roots), axis=1)
        arrivals = [np.nonzero(stream[d])[0] for d in range(plan.ndm)]
        agree &= all(list(found) == [600 + paths[d, channel]] for d, found in enumerate(arrivals))
    checks.check("path delays read from the entries match impulses through the executor", agree)

    # Exact delays at tolerance 0, and an error that a wrong shift shows
    exact = tree_plan.build_plan(units, list(range(24)), method="path", tolerance=0)
    checks.check("tolerance 0 gives every channel round(sweep u) exactly, each sum once",
                 tree_plan.delay_error(exact, units) == (0, 0.0) and not ancestry(exact),
                 f"{tree_plan.delay_error(exact, units)}, R {exact.count} against {plan.count}")
    root = plan.entries[-1]
    moved = tree.Entry(**{**vars(root), "shift": root.shift + 3})
    broken = tree.Plan(plan.entries[:-1] + [moved], plan.channels, plan.sweeps, plan.state_slots, plan.halvings)
    checks.check("a shift moved by 3 shows as an error of 3 samples", tree_plan.delay_error(broken, units)[0] >= 3)


def test_halving(checks):
    channels, ndm = 1024, 128
    plan = tree_plan.plan_for(tree_plan.band_table(channels), 1, ndm)
    for value in (-128, 127):
        leaves = np.full((512, channels), value, dtype=np.int64)
        run = tree_exec.execute(plan.entries, channels, ndm, leaves, 2)
        expect = value * channels >> plan.halvings
        checks.check(f"constant leaves {value} give roots {expect} without saturation",
                     plan.halvings == 2 and run.saturated == 0 and (run.roots[1] == expect).all(),
                     f"h = {plan.halvings}, saturated {run.saturated}")
    unhalved = [tree.Entry(**{**vars(entry), "halve": False}) for entry in plan.entries]
    run = tree_exec.execute(unhalved, channels, ndm, np.full((512, channels), -128, dtype=np.int64), 2)
    checks.check("the same plan without halving saturates", run.saturated > 0, f"{run.saturated} clamped samples")


def test_pulse(checks):
    M = 64
    table = tree_plan.band_table(M)
    units = search.table_entries(table, 1)

    # Follow the grid rule, one trial step of about the pulse's width
    cases = [(11, 1, 1, 12), (12, 2, 1, 12), (13, 4, 4, 12), (14, 4, 4, None)]
    plans = {step: tree_plan.build_plan(units, [step * d for d in range(64)]) for step in (1, 4)}
    blocks = 16
    for seed, width, step, block in cases:
        started = time.time()
        plan = plans[step]
        cfg = search.SearchConfig(ndm=64, dm0=0, dm_step=256 * step, nf=1, nt=1, norm_log2=7, warmup=3)
        first_searched = cfg.warmup + tree.ceil_div(max(plan.root_sweeps()), 256)
        rng = np.random.default_rng(seed)
        dm = float(rng.uniform(2, 62))
        if block is None:
            # Put the pulse in the first searched block of the largest trials
            dm = 62.6
            block = first_searched
        pulse = search_pulse.Pulse(dm=dm, sample=256 * block + int(rng.integers(0, 100)), width=width,
                                   snr=TARGET_SNR)
        count = 256 * blocks
        power = search_pulse.pulse_power(cfg, M, table, pulse, count + 256, rng)
        excise = np.zeros(count + 256, dtype=bool)
        found = {}
        for integer in (False, True):
            out, _ = search.normalize(np.floor(power) if integer else power, excise, cfg.norm_log2, integer=integer)
            _, best, run = tree_exec.search_tree(out, plan, cfg, blocks, integer=integer)
            found[integer] = best
        _, direct = search_pulse.run_search(power, excise, cfg, table, integer=False)
        end = pulse.sample + width - 1
        detail = ", ".join(f"{'integer' if key else 'float'} DM {best.dm} t {best.sample} w {1 << best.width_log2} "
                           f"S/N {best.snr:.2f}" for key, best in found.items())
        print(f"[tree] pulse DM {dm:.1f} t {end} w {width} on a grid of {step}: {detail}, direct search DM "
              f"{direct.dm} S/N {direct.snr:.2f}, {time.time() - started:.1f} s", flush=True)
        for integer, best in found.items():
            name = "integer" if integer else "float"
            checks.check(f"pulse seed {seed}: {name} run finds the trial within one", abs(best.dm - dm) <= 1)
            checks.check(f"pulse seed {seed}: {name} time less the sweep is the top-of-band time",
                         abs(best.sample - end) <= width and abs(best.width_log2 - np.log2(width)) <= 1
                         and best.block >= first_searched)
        checks.check(f"pulse seed {seed}: float S/N near {TARGET_SNR}", 0.7 * TARGET_SNR <= found[False].snr
                     <= 1.3 * TARGET_SNR)
        checks.check(f"pulse seed {seed}: integer S/N loss at most 5%",
                     found[True].snr >= (1 - MAX_LOSS) * found[False].snr,
                     f"{100 * (1 - found[True].snr / found[False].snr):.2f}% loss")


def test_warmup(checks, rng):
    cfg = search.SearchConfig(ndm=4, warmup=1, snr_thresh=1)
    sweeps = [0, 255, 256, 700]
    state = search.boxcar_state(4)
    quiet_ok = True
    seeded_ok = True
    times_ok = True
    for block in range(6):
        series = rng.integers(-3000, 3000, size=(4, 256))
        series[:, 100] += 40000
        direct = copy.deepcopy(state)
        direct_events, _, _ = search.boxcar_block(series, block, cfg, direct)
        events, _, _, quiet = tree_exec.boxcar_block(series, block, cfg, sweeps, state)
        expect_quiet = [block < cfg.warmup + tree.ceil_div(sweep, 256) for sweep in sweeps]
        peaks = {event.dm for event in events if event.kind == search.PEAK}
        quiet_ok &= list(quiet) == expect_quiet and all(not expect_quiet[d] for d in peaks) and \
            len(peaks) == 4 - sum(expect_quiet)
        shifted = [(event.dm, event.sample - sweeps[event.dm], event.width_log2, event.snr)
                   for event in direct_events if event.kind == search.PEAK and not expect_quiet[event.dm]]
        times_ok &= shifted == [(event.dm, event.sample, event.width_log2, event.snr)
                                for event in events if event.kind == search.PEAK]
        times_ok &= all(event.sample >= 0 for event in events if event.kind == search.PEAK)
        for d, sweep in enumerate(sweeps):
            if block < max(cfg.warmup, 1) + tree.ceil_div(sweep, 256):
                seeded_ok &= state.mean[d] == series[d].sum()
    checks.check("trial d makes no peak for W + ceil(sweep_d / 256) blocks", quiet_ok)
    checks.check("warm-up blocks seed the statistics again", seeded_ok)
    checks.check("peak times have the sweep subtracted and are never negative", times_ok)


def test_jobs(checks):
    cases = [(19477, 2048, "the builder's R"), (21493, 2048, "R 21,493")]
    for entries, ndm, label in cases:
        jobs = tree.split_jobs(entries, ndm)
        seen = []
        contiguous = True
        position = 0
        for job in jobs:
            contiguous &= job.first == position and job.count > 0
            position += job.count
            seen.extend(job.trials(entries, ndm))
        label = f"C 1,024, N_DM 2,048 with {label}"
        checks.check(f"{label}: jobs cover every entry once in order", contiguous and position == entries)
        checks.check(f"{label}: the jobs' roots are every trial once, in order", seen == list(range(ndm)))
        largest = max(job.count for job in jobs)
        roots = max(job.roots for job in jobs)
        checks.check(f"{label}: no job over 256 entries or 64 roots", largest <= 256 and roots <= 64,
                     f"{len(jobs)} jobs, largest {largest} entries and {roots} roots")
        ends = all(job.count == 256 or job.roots == 64 or job.first + job.count == entries for job in jobs)
        checks.check(f"{label}: each job ends at 256 entries, 64 roots or R - 1", ends)
        total = sum(job.nominal for job in jobs)
        checks.check(f"{label}: nominal charges add up to the block's clocks",
                     total == tree.block_clocks(entries, ndm) and jobs[0].first_of_block
                     and not any(job.first_of_block for job in jobs[1:]))

    # Check the job that holds the first root entries at R 21,493
    jobs = tree.split_jobs(21493, 2048)
    boundary = [job for job in jobs if job.first <= 19456 < job.first + job.count][0]
    checks.check("the job holding entry 19,456 has at most 64 roots", boundary.roots <= 64,
                 f"entries {boundary.first} to {boundary.first + boundary.count - 1}, {boundary.roots} roots")

    # Check the largest job and its limit
    job = tree.split_jobs(256, 64)[0]
    largest = 192 * tree.K_ROW + 64 * tree.K_ROOT + tree.K_BLOCK
    checks.check(f"64 roots after 192 rows make the largest job, {largest:,} clocks, stopped at {4 * largest:,}",
                 (job.count, job.roots, job.nominal, job.limit) == (256, 64, largest, 4 * largest))
    jobs = tree.split_jobs(300, 64)
    got = [(job.count, job.roots, job.nominal) for job in jobs]
    checks.check("R 300 and N_DM 64 split into 236 rows with 20 roots, then 44 roots",
                 got == [(256, 20, 236 * tree.K_ROW + 20 * tree.K_ROOT + tree.K_BLOCK), (44, 44, 44 * tree.K_ROOT)], f"{got}")


def test_load(checks):
    got = tree.load(21493, 2048, 4, 4096)
    checks.check("load of C 1,024, N_DM 2,048, R 21,493, N_t 4 at M 4,096 is 11,856,384", got == 11856384,
                 f"{got}, {got / (1 << 24):.1%} of the engine")
    exact = (21493 - 2048) * tree.K_ROW + 2048 * tree.K_ROOT + tree.K_BLOCK
    block_period = 64 * 4 * 4096
    checks.check("load is the engine share of a block period", got == -(-exact * (1 << 24) // block_period))

    got_registers = tree.TreeConfig(1024, 21493, 0x1000040, 0x2001000).registers()
    checks.check("tree register values", got_registers == {
        "TREE_MODE": 0x04000001, "TREE_ENTRIES": 0x53F5, "TREE_PLAN": 0x1000040, "TREE_STATE": 0x2001000},
        f"{got_registers}")

    cfg = search.SearchConfig(ndm=2048, nf=4, nt=4)
    config = tree.TreeConfig(channels=1024, entries=21493)
    window = search.window_bytes(1024, 2048)
    cases = [
        ("admitted", cfg, config, {}, search.COMMIT_OK),
        ("R below N_DM", cfg, tree.TreeConfig(1024, 2047), {}, search.COMMIT_RANGE),
        ("C_plan against M / N_f", cfg, tree.TreeConfig(512, 21493), {}, tree.COMMIT_PLAN),
        ("C_plan against a pending mode", cfg, config, {"pending_M": 2048}, tree.COMMIT_PLAN),
        ("N_f before C_plan", search.SearchConfig(ndm=2048, nf=3, nt=4), config, {}, search.COMMIT_NF),
        ("DM0 and DMSTEP unchecked", search.SearchConfig(ndm=2048, nf=4, nt=4, dm0=1 << 20, dm_step=4095), config,
         {}, search.COMMIT_OK),
        ("load sum", cfg, config, {"other_loads": [search.LOAD_LIMIT - got + 1]}, search.COMMIT_LOAD),
        ("window size", cfg, config, {"window_size": window - 1}, search.COMMIT_WINDOW_SIZE),
    ]
    for label, item, tree_cfg, extra, code in cases:
        got_code = tree.commit_reason(item, tree_cfg, 4096, **extra)
        checks.check(f"tree commit check {label}", got_code == code, f"got {got_code}")


def test_scheduler(checks):
    M = 256
    slow = search.SearchConfig(ndm=1024, nf=1, nt=20, nsk=256)
    fast = search.SearchConfig(ndm=1, nf=16, nt=1, nsk=256)
    entries = 7421
    period = 64 * fast.nt * M
    load = tree.load(entries, slow.ndm, slow.nt, M) + search.load(fast)
    checks.check("slow tree instance and fast direct instance are admitted", load <= search.LOAD_LIMIT,
                 f"load {load / (1 << 24):.3f}")

    for factor in (1, 3):
        streams = [search_sched.Stream(slow, 0, True, search_sched.TreeJobs(entries, lambda b, j, f=factor:
                                                                           f * j.nominal)),
                   search_sched.Stream(fast, 1000)]
        started = time.time()
        result = search_sched.simulate(streams, M, 12 * 64 * slow.nt * M)
        records = result.tree_jobs
        paid = all(record.late == max(0, record.elapsed - record.job.nominal) for record in records)
        slow_paid = all(record.job.nominal + record.late == record.elapsed for record in records
                        if record.elapsed > record.job.nominal)
        wait = result.worst_wait(1)
        checks.check(f"tree jobs at {factor} times their charge pay E - N at their end", paid and slow_paid
                     and not result.faults and (factor == 1 or all(r.late > 0 for r in records)),
                     f"{len(records)} jobs, {time.time() - started:.1f} s")
        checks.check(f"tree jobs at {factor} times their charge keep the direct instance's wait bounded",
                     wait <= 2.5 and not [item for item in result.overruns if item[0] == 1],
                     f"worst wait {wait:.2f} blocks of {period} clocks")

    # Stop a job at four times its charge
    streams = [search_sched.Stream(slow, 0, True, search_sched.TreeJobs(entries, lambda b, j: 5 * j.nominal)),
               search_sched.Stream(fast, 1000)]
    result = search_sched.simulate(streams, M, 4 * 64 * slow.nt * M)
    first = result.tree_jobs[0]
    later = [grant for grant in result.grants if grant[0] == 0 and grant[2] > first.grant]
    checks.check("a job at five times its charge is stopped at 4 N and faults with rule 6",
                 len(result.faults) == 1 and result.faults[0][3] == tree.RULE_TIME and first.job.nominal == 256 * tree.K_ROW + tree.K_BLOCK
                 and first.faulted and first.end == first.grant + 4 * first.job.nominal and not later,
                 f"fault {result.faults}, job {first.job.nominal} clocks granted at {first.grant}")
    fast_blocks = sum(1 for record in result.blocks if record.inst == 1)
    bound = first.job.limit / period + 0.25
    checks.check("the direct instance runs on after the fault, waiting at most the stopped job", fast_blocks >= 55
                 and not result.overruns and result.worst_wait(1) <= bound,
                 f"{fast_blocks} blocks, worst wait {result.worst_wait(1):.2f} of {bound:.2f} blocks")
    edge = [search_sched.Stream(slow, 0, True, search_sched.TreeJobs(entries, lambda b, j: j.limit - 400))]
    result = search_sched.simulate(edge, M, 2 * 64 * slow.nt * M)
    checks.check("a job that ends just before its limit does not fault", not result.faults
                 and all(record.elapsed < record.job.limit for record in result.tree_jobs))

    # Give a small job the floor of 4 K_block
    roots = search.SearchConfig(ndm=128, nf=1, nt=4, nsk=256)
    for clocks, faults in ((4 * 3584 + 1000, False), (16500, True)):
        def timing(block, job, clocks=clocks):
            return job.nominal if job.first_of_block else clocks

        streams = [search_sched.Stream(roots, 0, True, search_sched.TreeJobs(128, timing))]
        result = search_sched.simulate(streams, M, 3 * 64 * roots.nt * M)
        second = result.tree_jobs[1]
        stopped = second.faulted and second.end == second.grant + 16384
        checks.check(f"a 64-root job of {second.job.nominal} clocks that runs {clocks} clocks "
                     f"{'faults at 16,384' if faults else 'does not fault'}",
                     second.job.nominal == 3584 and (stopped if faults else not result.faults),
                     f"E {second.elapsed}")


def main():
    checks = Checks("tree")
    rng = np.random.default_rng(41)
    print("[tree] entry encoding", flush=True)
    test_encoding(checks, rng)
    print("[tree] plan faults", flush=True)
    test_faults(checks)
    print("[tree] executor against a per-sample loop", flush=True)
    test_executor(checks, rng)
    print("[tree] reference builder", flush=True)
    test_builder(checks)
    print("[tree] channel delay error", flush=True)
    test_delay_error(checks)
    print("[tree] halving", flush=True)
    test_halving(checks)
    print("[tree] dispersed pulse", flush=True)
    test_pulse(checks)
    print("[tree] warm-up", flush=True)
    test_warmup(checks, rng)
    print("[tree] jobs", flush=True)
    test_jobs(checks)
    print("[tree] load", flush=True)
    test_load(checks)
    print("[tree] scheduler", flush=True)
    test_scheduler(checks)
    return checks.finish()


if __name__ == "__main__":
    sys.exit(main())
