#!/usr/bin/env python3
"""Check drained rows, drain order and job splits of the dedispersion engine test."""

import json
import sys
from pathlib import Path

import numpy as np

RING_SAMPLES = 16384
LANES = 16


def job_sizes(ndm):
    jobs = -(-ndm // 64)
    quotient, extra = divmod(ndm, jobs)
    return [quotient + 1] * extra + [quotient] * (jobs - extra)


def expected_jobs(inst):
    jobs = []
    for block in range(inst["blocks"]):
        low = 0
        sizes = job_sizes(inst["ndm"])
        for index, size in enumerate(sizes):
            jobs.append((block, low, size, int(index == len(sizes) - 1)))
            low += size
    return jobs


def delays(inst, table, grid=None):
    """Delay of every trial and instance channel, from the specification's formula."""
    nf = inst["nf"]
    channels = inst["channels"]
    dm0, step = grid if grid else (inst["dm0"], inst["step"])
    bottom = dm0 + np.arange(inst["ndm"], dtype=np.int64) * step
    fraction = table[np.arange(channels) * nf + nf // 2].astype(np.int64)
    return (bottom[:, None] * fraction[None, :] + (1 << 23)) >> 24


def dedispersed(ring, delay, block, flags, nsk):
    """S(d, t) for the 256 samples of a block, summed channel by channel.

    A sample reads as 0 where its channel is flagged in its SK window of nsk
    samples, the flags being kept for the last 64 windows.
    """
    times = 256 * block + np.arange(256)
    total = np.zeros((delay.shape[0], 256), dtype=np.int64)
    for channel in range(ring.shape[0]):
        index = times[None, :] + delay[:, channel][:, None]
        kept = ~flags[(index // nsk) % flags.shape[0], channel]
        total += ring[channel][index % RING_SAMPLES] * kept
    return total


def charged_clocks(inst, mode, sizes=None, grid=None):
    """Engine clocks that admission charges for one block of the instance, or for jobs of it.

    Every job pays its channel blocks and, as E x M/256, the load of its first
    window that the job before it may not cover.
    """
    dm0, step = grid if grid else (inst["dm0"], inst["step"])
    delay_max = -(-(dm0 + (inst["ndm"] - 1) * step) // 256)
    tiles = -(-(delay_max + 256) // 16) + 1
    sizes = sizes or job_sizes(inst["ndm"])
    work = sum(max(128 * size, 9 * tiles) for size in sizes)
    overlap = sum(max(0, min(128 * size, 9 * tiles) - 64) for size in sizes)
    return work * inst["channels"] / 32 + overlap * mode / 256


def block_grids(lines, instances, switch):
    """Grid of each started block from the engine's block configuration, checked.

    Every block of an instance without a change must carry its own grid. The
    changed instance must take the old grid before the changed block, the new
    one after it, and one of the two, the same for every job, at that block.
    """
    failures = 0
    grids = {}
    for line in lines:
        fields = line.split()
        if not fields or fields[0] != "B":
            continue
        inst, block, ndm, dm0, step = (int(value) for value in fields[2:7])
        if inst not in instances:
            print(f"check: block start for instance {inst}, which is not running")
            failures += 1
            continue
        cfg = instances[inst]
        old = (cfg["dm0"], cfg["step"])
        new = (switch["dm0"], switch["step"]) if switch and switch["inst"] == inst else old
        if switch and switch["inst"] == inst:
            if block < switch["block"]:
                allowed = [old]
            elif block > switch["block"]:
                allowed = [new]
            else:
                allowed = [old, new]
        else:
            allowed = [old]
        if ndm != cfg["ndm"] or (dm0, step) not in allowed:
            print(f"check: instance {inst} block {block} started with N_DM {ndm}, DM0 {dm0}, step "
                  f"{step}, expected N_DM {cfg['ndm']} and one of {allowed}")
            failures += 1
        grids.setdefault(inst, {})[block] = (dm0, step)
    if switch:
        chosen = grids.get(switch["inst"], {}).get(switch["block"])
        name = {(switch["dm0"], switch["step"]): "new", None: "none"}.get(chosen, "old")
        print(f"check: instance {switch['inst']} block {switch['block']} runs the {name} grid, "
              f"changed at clock {switch['offset']} from its first grant")
        if chosen is None:
            failures += 1
    return grids, failures


def check_job_charges(lines, instances, grids, mode, enforce=True):
    """Engine clocks of the jobs against the admission charges of those jobs.

    The fetch of one job overlaps the accumulation of the job before it, so a
    job is measured as part of its run: the jobs that follow each other without
    a wait. From the end of a run's first job, the engine clocks to the end of
    every later job of the run, less the clocks in which the accumulator waited
    for a bank that the drain held, must stay within the sum of those jobs'
    charges. A run ends where the fetcher could take a job while no instance
    had a block ready, or where a restart, fault or reset came. Its first job
    then also waits for its first window, which the charge does not cover, so
    that job's own ratio is only printed. A job that a restart, fault or reset
    discards ends nowhere and is skipped.
    """
    failures = 0
    taken = []
    last_done = None
    kill_next = False
    run_clocks = 0
    run_charge = 0.0
    worst_run = (0.0, None)
    worst_first = (0.0, None)
    in_run = 0
    firsts = 0
    for line in lines:
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "X":
            taken.clear()
            last_done = None
        elif fields[0] in ("R", "F"):
            taken = [entry[:5] + (True,) for entry in taken]
            kill_next = True
        elif fields[0] == "G":
            cycle, inst, block, low, size = (int(value) for value in fields[1:6])
            taken.append((cycle, inst, block, low, size, kill_next))
            kill_next = False
        elif fields[0] == "J":
            cycle, inst, block, low, stale, starved, drain_wait = (int(value) for value in fields[1:8])
            match = next((k for k, entry in enumerate(taken) if entry[1:4] == (inst, block, low)), None)
            if match is None:
                print(f"check: job end ({inst}, {block}, {low}) at cycle {cycle} with no such job taken")
                failures += 1
                continue
            for entry in taken[:match]:
                if not entry[5]:
                    print(f"check: job ({entry[1]}, {entry[2]}, {entry[3]}) taken at cycle {entry[0]} "
                          f"has not ended when a later job ends at cycle {cycle}")
                    failures += 1
            take, size, affected = taken[match][0], taken[match][4], taken[match][5]
            del taken[:match + 1]
            follows = last_done is not None and starved == 0 and not affected and not stale
            start = last_done if last_done is not None and take <= last_done else take
            last_done = cycle
            if stale:
                continue
            grid = grids.get(inst, {}).get(block)
            charge = charged_clocks(instances[inst], mode, [size], grid)
            what = (inst, block, low, size)
            if follows:
                run_clocks += cycle - start - drain_wait
                run_charge += charge
                in_run += 1
                ratio = run_clocks / run_charge
                if ratio > worst_run[0]:
                    worst_run = (ratio, what + (run_clocks, run_charge))
            else:
                run_clocks = 0
                run_charge = 0.0
                firsts += 1
                ratio = (cycle - start - drain_wait) / charge
                if ratio > worst_first[0]:
                    worst_first = (ratio, what + (cycle - start - drain_wait, charge))
    for name, count, (ratio, what) in (("within a run", in_run, worst_run),
                                        ("first of a run", firsts, worst_first)):
        if count:
            inst, block, low, size, clocks, charge = what
            print(f"check: {count} jobs {name}, worst {ratio:.4f} of the charge (to instance {inst} "
                  f"block {block} dm {low}, {size} trials: {clocks} clocks, {charge:.1f} charged)")
    if not in_run and not firsts:
        print("check: no job to compare with its charge")
        failures += 1
    if worst_run[0] > 1.0:
        print("check: the engine takes longer than admission charges")
        failures += int(enforce)
    return failures


def check_rate(outdir, instances, mode):
    """Engine clocks per block from each instance's first grant, against its charge."""
    failures = 0
    for line in (outdir / "rate.txt").read_text().splitlines():
        index, blocks, first, last = (int(value) for value in line.split())
        clocks = (last - first) / blocks
        charge = charged_clocks(instances[index], mode)
        print(f"check: instance {index}: {clocks:.1f} engine clocks per block over {blocks} "
              f"blocks, {charge:.1f} charged")
        if clocks > charge:
            print(f"check: instance {index}: the engine takes longer than admission charges")
            failures += 1
    return failures


def signed_sum(text):
    value = int(text, 16)
    return value - (1 << 20) if value >= (1 << 19) else value


def split_epochs(lines, tag, instances, resets, faults=None):
    """Rows or grants of each instance, split at its restarts, faults and resets."""
    epochs = {index: [[]] for index in instances}
    for line in lines:
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "X":
            for index in instances:
                resets.setdefault(index, set()).add(len(epochs[index]) - 1)
                epochs[index].append([])
        elif fields[0] in ("R", "F"):
            inst = int(fields[1])
            epochs.setdefault(inst, [[]]).append([])
            if fields[0] == "F" and faults is not None:
                faults.setdefault(inst, set()).add(len(epochs[inst]) - 2)
        elif fields[0] == tag:
            inst = int(fields[2] if tag == "G" else fields[1])
            values = [int(value) for value in fields[1:10 if tag == "D" else None]]
            if tag == "D":
                values += [signed_sum(value) for value in fields[10:]]
            epochs.setdefault(inst, [[]])[-1].append(values)
    return epochs


def check_queued_restart(index, lines):
    """A job that joins the drain queue in its restart's clock is dropped, never drained."""
    marks = [k for k, line in enumerate(lines) if line.split()[:2] == ["K", str(index)]]
    if len(marks) != 1:
        print(f"check: instance {index}: {len(marks)} restarts as a job joined the drain queue, "
              f"expected 1")
        return 1
    block, low = (int(value) for value in lines[marks[0]].split()[2:4])
    for line in lines[marks[0] + 1:]:
        fields = line.split()
        if len(fields) < 4 or fields[0] not in ("Q", "D") or int(fields[1]) != index:
            continue
        if fields[0] == "Q" and (int(fields[2]), int(fields[3])) == (block, low):
            print(f"check: instance {index}: job at block {block} dm {low}, queued in its "
                  f"restart's clock, was dropped")
            return 0
        if fields[0] == "D" and (int(fields[2]), int(fields[3])) == (block, low):
            print(f"check: instance {index}: job at block {block} dm {low}, queued in its "
                  f"restart's clock, drained with stale {fields[9]}")
            return 1
    print(f"check: instance {index}: job at block {block} dm {low}, queued in its restart's "
          f"clock, never left the queue")
    return 1


def check_swap_window(lines, drains, bank_swap):
    """Old-stream jobs in the hold of a bank swap, each drained whole.

    The instance that triggers the swap must drain whole, before its restart,
    a job that was in progress at the swap or one that it took after the
    swap, as the scenario asks, so that such a job is compared with the old
    table.
    """
    index = bank_swap["inst"]
    swap_at = next(int(line.split()[1]) for line in lines if line.startswith("S "))
    taken_at = {}
    ended_at = {}
    for line in lines:
        fields = line.split()
        if fields and fields[0] == "R" and int(fields[1]) == index:
            break
        if fields and fields[0] == "G" and int(fields[2]) == index:
            taken_at[(int(fields[3]), int(fields[4]))] = int(fields[1])
        if fields and fields[0] == "J" and int(fields[2]) == index and fields[5] == "0":
            ended_at[(int(fields[3]), int(fields[4]))] = int(fields[1])
    drained = {(fields[1], fields[2]) for fields in drains.get(index, [[]])[0] if not fields[8]}
    after = [job for job, cycle in taken_at.items() if cycle > swap_at and job in drained]
    across = [job for job, cycle in taken_at.items()
              if cycle <= swap_at and ended_at.get(job, -1) > swap_at and job in drained]
    print(f"check: instance {index}: swap at cycle {swap_at}, {len(across)} old-stream jobs "
          f"in progress and {len(after)} taken after it drained whole before the restart")
    if not {"across": across, "after": after}[bank_swap["want"]]:
        print(f"check: instance {index}: no old-stream job {bank_swap['want']} the swap was drained")
        return 1
    return 0


def main():
    outdir = Path(sys.argv[1])
    scenario = json.loads((outdir / "scenario.json").read_text())
    instances = {int(key): value for key, value in scenario["instances"].items()}
    table = np.load(outdir / "delay.npy")
    # After a bank swap every restarted stream reads the new table
    bank_swap = scenario.get("bank_swap")
    new_table = np.load(outdir / "delay_new.npy") if bank_swap else table
    resets = {}
    faults = {}
    drains = split_epochs((outdir / "drain.txt").read_text().splitlines(), "D", instances, resets,
                          faults)
    queue_drops = {}
    for line in (outdir / "drain.txt").read_text().splitlines():
        if line.startswith("Q "):
            inst = int(line.split()[1])
            queue_drops[inst] = queue_drops.get(inst, 0) + 1
    grant_lines = (outdir / "grants.txt").read_text().splitlines()
    grants = split_epochs(grant_lines, "G", instances, {})
    failures = 0
    if scenario.get("rate_check"):
        failures += check_rate(outdir, instances, scenario["mode"])
    switch = scenario.get("switch")
    grids, grid_failures = block_grids(grant_lines, instances, switch)
    failures += grid_failures
    # The dedisp_charge test enforces the charges of every job
    failures += check_job_charges(grant_lines, instances, grids, scenario["mode"], enforce=False)

    for index, inst in instances.items():
        ring = np.load(outdir / f"ring{index}.npy").astype(np.int64)
        delay = delays(inst, table)
        new_delay = delays(inst, new_table)
        print(f"check: instance {index}: delays {delay.min()} to {delay.max()} samples")
        if bank_swap:
            print(f"check: instance {index}: delays {new_delay.min()} to {new_delay.max()} samples "
                  f"after the swap")
        if "delay_exact" in inst and max(delay.max(), new_delay.max()) != inst["delay_exact"]:
            print(f"check: instance {index}: largest delay {delay.max()}, the scenario gave "
                  f"{inst['delay_exact']}")
            failures += 1
        jobs = expected_jobs(inst)
        flags = np.load(outdir / f"sk{index}.npy")
        nsk = 256 << inst["sk_code"]
        sums = {}
        for block in range(inst["blocks"]):
            grid = grids.get(index, {}).get(block) if switch and switch["inst"] == index else None
            sums[block] = dedispersed(ring, delays(inst, table, grid) if grid else delay, block, flags, nsk)
        new_sums = {}
        if bank_swap:
            for block in range(inst["blocks"]):
                new_sums[block] = dedispersed(ring, new_delay, block, flags, nsk)
            changed = sum(int((new_sums[block] != sums[block]).sum()) for block in range(inst["blocks"]))
            print(f"check: instance {index}: {changed} sums differ between the two tables")
            if changed == 0:
                print(f"check: instance {index}: the tables give the same sums, so the swap is not tested")
                failures += 1
        unflagged = np.zeros_like(flags)
        zeroed = sum(int((sums[block] != dedispersed(ring, delay, block, unflagged, nsk)).sum())
                     for block in range(min(inst["blocks"], 2)))
        print(f"check: instance {index}: SK window {nsk}, {int(flags.sum())} window channels "
              f"flagged, {zeroed} sums of the first blocks changed by the flags")
        if flags.any() and zeroed == 0:
            print(f"check: instance {index}: the flags change no sum, so the zeroing is not tested")
            failures += 1
        inst_grants = grants.get(index, [[]])
        inst_drains = drains.get(index, [[]])
        print(f"check: instance {index}: {len(jobs)} jobs expected per stream, "
              f"{sum(len(epoch) for epoch in inst_grants)} granted, "
              f"{sum(len(epoch) for epoch in inst_drains)} beats drained")

        # Job splits: each stream takes a prefix of the expected jobs, the last stream all of them
        for number, epoch in enumerate(inst_grants):
            taken = [(block, low, size, last) for _, _, block, low, size, last, _ in epoch]
            final = number == len(inst_grants) - 1 and not inst["fault"]
            if (final and taken != jobs) or taken != jobs[:len(taken)]:
                print(f"check: instance {index} stream {number}: jobs {taken[:6]} expected {jobs[:6]}")
                failures += 1

        # A job that began draining before a restart or fault completes in the
        # old stream, and exactly its beats taken from the restart on are stale
        stale_tail = {}
        for number, epoch in enumerate(inst_drains):
            early = [k for k, fields in enumerate(epoch) if fields[8]]
            if early and (number == 0 or early != list(range(len(early))) or
                          number - 1 in resets.get(index, set())):
                print(f"check: instance {index} stream {number}: stale beats where none may be, "
                      f"first at beat {early[0]}")
                failures += 1
        for number in range(len(inst_drains) - 1):
            if number in resets.get(index, set()):
                continue
            old, new = inst_drains[number], inst_drains[number + 1]
            moved = 0
            while new and new[0][8]:
                old.append(new.pop(0))
                moved += 1
            stale_tail[number] = moved
            if moved and any(fields[6] for fields in old[-moved:-1]):
                print(f"check: instance {index} stream {number}: stale beats span more than one job")
                failures += 1
            print(f"check: instance {index} stream {number}: {moved} stale beats after its "
                  f"{'fault' if number in faults.get(index, set()) else 'restart'}")
        for number in sorted(faults.get(index, set()), reverse=True):
            if inst_drains[number + 1]:
                print(f"check: instance {index}: {len(inst_drains[number + 1])} fresh beats after its fault")
                failures += 1
            del inst_drains[number + 1]
        if (inst["restart"] < 0 or inst.get("stale")) and not stale_tail.get(0):
            print(f"check: instance {index}: the restart or fault came with no job draining")
            failures += 1
        if inst.get("queued"):
            failures += check_queued_restart(index, (outdir / "drain.txt").read_text().splitlines())
        if inst["restart"] < 0 and not queue_drops.get(index):
            print(f"check: instance {index}: the restart found no finished job queued for the drain")
            failures += 1

        # Rows: whole jobs in order, values from the rings
        for number, epoch in enumerate(inst_drains):
            order = []
            for block, low, size, last in jobs:
                for dm in range(low, low + size):
                    for row in range(4):
                        for part in range(4):
                            order.append((block, dm, row, part, int(row == 3 and part == 3),
                                          int(dm == low + size - 1 and row == 3 and part == 3),
                                          int(last and dm == low + size - 1 and row == 3 and part == 3)))
            final = number == len(inst_drains) - 1 and not inst["fault"]
            seen = [tuple(fields[1:8]) for fields in epoch]
            # A reset may cut a job short, a restart never does
            cut = number in resets.get(index, set())
            if (final and seen != order) or seen != order[:len(seen)] or (seen and not seen[-1][5] and not cut):
                mismatch = next((k for k, (a, b) in enumerate(zip(seen, order)) if a != b), len(seen))
                print(f"check: instance {index} stream {number}: drain order differs at beat {mismatch} "
                      f"of {len(seen)} (expected {len(order)})")
                failures += 1
            bad = 0
            # The stream that ran at the swap keeps the old table to its end
            stream_sums = new_sums if bank_swap and number > 0 else sums
            for fields in epoch:
                block, dm, row, part = fields[1:5]
                start = 64 * row + 16 * part
                want = stream_sums[block][dm, start:start + LANES]
                got = np.array(fields[9:9 + LANES])
                if not np.array_equal(got, want):
                    if bad < 5:
                        print(f"check: instance {index} block {block} dm {dm} row {row} part {part}: "
                              f"got {got.tolist()} expected {want.tolist()}")
                    bad += 1
            if bad:
                failures += 1
            print(f"check: instance {index} stream {number}: {len(epoch)} beats, {bad} wrong")

        # A read error stops the instance and discards the job that got it
        if inst["fault"]:
            taken = sum(len(epoch) for epoch in inst_grants)
            fault_job = abs(inst["fault"])
            killed = inst_grants[0][fault_job - 1]
            drained = {(fields[1], fields[2]) for fields in inst_drains[0]}
            if taken != fault_job or (killed[2], killed[3]) in drained:
                print(f"check: instance {index}: {taken} jobs after a fault at job {fault_job}, "
                      f"faulted job drained: {(killed[2], killed[3]) in drained}")
                failures += 1
            else:
                print(f"check: instance {index}: stopped after its faulted job, which was discarded")

        # A restart discards the job that was reading when it came
        if inst["restart"] > 0 and len(inst_grants) > 1:
            killed = inst_grants[0][inst["restart"] - 1]
            block, low = killed[2], killed[3]
            drained = {(fields[1], fields[2]) for fields in inst_drains[0]}
            if (block, low) in drained:
                print(f"check: instance {index}: job at block {block} dm {low} drained after its restart")
                failures += 1
            else:
                print(f"check: instance {index}: job at block {block} dm {low} discarded by the restart")

    if bank_swap:
        failures += check_swap_window(grant_lines, drains, bank_swap)

    if failures:
        print(f"check: FAILED, {failures} failures")
        return 1
    print("check: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
