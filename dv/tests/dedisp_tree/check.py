#!/usr/bin/env python3
"""Check the engine's tree and direct rows, charges, late payments and faults against the model."""

import json
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from cor_model import search, tree, tree_exec, tree_plan  # noqa: E402

M = 256
ROWS = 4
PARTS = 4
LANES = 16
CREDIT_LIMIT = 1 << 21


def fail(errors, text):
    errors.append(text)
    if len(errors) <= 20:
        print(f"ERROR: {text}")


def expected_rows(outdir, index, spec, table):
    """(blocks, N_DM, 256) rows of an instance from its ring and plan or grid."""
    samples = np.load(outdir / f"ring{index}.npy")
    channels = samples.shape[0]
    out = samples.T
    if spec["tree"]:
        plan = tree_plan.plan_for(table, spec["nf"], spec["ndm"])
        run = tree_exec.execute(plan.entries, channels, spec["ndm"], out, spec["blocks"])
        if run.fault:
            raise ValueError(f"instance {index}: the model faults the plan, {run.fault}")
        return np.asarray(run.roots, dtype=np.int64), plan.root_sweeps(), tree.split_jobs(plan.count, spec["ndm"])
    cfg = search.SearchConfig(ndm=spec["ndm"], dm0=spec["dm0"], dm_step=spec["step"], nf=spec["nf"])
    delay = search.delays(cfg, table)
    rows = np.array([search.dedisperse(out, delay, block) for block in range(spec["blocks"])])
    return rows, [0] * spec["ndm"], []


def signed20(text):
    value = int(text, 16)
    return value - (1 << 20) if value >= 1 << 19 else value


def parse(path):
    """Events of the log, a drained beat's 16 sums as 20-bit hex."""
    events = []
    for line in path.read_text().splitlines():
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "D":
            events.append(("D", [int(value) for value in fields[1:8]] + [signed20(value) for value in fields[8:]]))
        else:
            events.append((fields[0], [int(value) for value in fields[1:]]))
    return events


def check_rows(events, index, spec, rows, sweeps, errors):
    """Every row of the instance's last stream once, matching the model; stale rows ignored."""
    stream = 0
    seen = {}
    stale = 0
    for kind, values in events:
        if kind == "R" and values[1] == index:
            stream += 1
            seen = {}
        if kind != "D" or values[0] != index:
            continue
        _, block, dm, row, part, is_stale, sweep = values[:7]
        sums = values[7:]
        if is_stale:
            stale += 1
            continue
        key = (block, dm, row, part)
        if key in seen:
            fail(errors, f"instance {index}: row beat {key} drained twice")
        seen[key] = True
        if block >= spec["blocks"] or dm >= spec["ndm"]:
            fail(errors, f"instance {index}: beat of block {block} trial {dm} outside the scenario")
            continue
        if sweep != sweeps[dm]:
            fail(errors, f"instance {index}: trial {dm} sweep {sweep}, expected {sweeps[dm]}")
        first = row * 64 + part * LANES
        want = rows[block, dm, first:first + LANES]
        if list(want) != sums:
            fail(errors, f"instance {index}: block {block} trial {dm} samples {first}..: {sums[:4]}.., "
                         f"expected {list(want[:4])}..")
    return seen, stale, stream


def check_charges(events, index, jobs, errors):
    """Nominal charge at each grant, late payment max(0, E - N) at each end, from a zero load.
    A job starts at its grant or at the end of the direct job before it, whichever is later."""
    credit = 0
    expected = []
    grant = None
    start = None
    charge = None
    job_index = 0
    lates = 0
    for kind, values in events:
        if kind == "R" and values[1] == index:
            credit = 0
            job_index = 0
            expected.append(0)
        if kind == "G" and values[1] == index:
            grant, charge = values[0], values[2]
            start = grant
            job = jobs[job_index % len(jobs)]
            if charge != job.nominal or values[3] != job.first or values[4] != job.count:
                fail(errors, f"instance {index}: job at entry {values[3]} of {values[4]} charged {charge}, "
                             f"expected entry {job.first} of {job.count} charged {job.nominal}")
            job_index += 1
            credit = max(credit - 2 * charge, -CREDIT_LIMIT)
            expected.append(credit)
        if kind == "I" and grant is not None and start == grant and values[0] > grant:
            start = values[0]
        if kind == "E" and values[1] == index and grant is not None:
            elapsed = values[0] - start
            if values[2] != elapsed:
                fail(errors, f"instance {index}: job end reports {values[2]} clocks, {elapsed} from its start "
                             f"(grant {grant}, start {start})")
            late = tree.late_payment(charge, elapsed)
            # A job stopped by the limit faults its instance, whose credit
            # returns to zero instead
            if late and not values[3]:
                credit = max(credit - 2 * late, -CREDIT_LIMIT)
                expected.append(credit)
                lates += 1
        if kind == "P" and values[1] == index:
            credit = 0
            expected.append(0)
    seen = [values[2] for kind, values in events if kind == "C" and values[1] == index]
    dedup = [value for k, value in enumerate(expected) if k == 0 or value != expected[k - 1]]
    seen_dedup = [value for k, value in enumerate(seen) if k == 0 or value != seen[k - 1]]
    if dedup and dedup[0] == 0:
        dedup = dedup[1:]
    if seen_dedup and seen_dedup[0] == 0:
        seen_dedup = seen_dedup[1:]
    if seen_dedup != dedup:
        fail(errors, f"instance {index}: credits {seen_dedup[:8]}.. against the charges' {dedup[:8]}..")
    return lates


def main():
    outdir = Path(sys.argv[1])
    seed = int(sys.argv[2])
    scenario = json.loads((outdir / "scenario.json").read_text())
    events = parse(outdir / "events.txt")
    table = tree_plan.band_table(M)
    errors = []
    if not events or events[-1][0] != "X":
        fail(errors, "event log incomplete")
    for index_text, spec in scenario["instances"].items():
        index = int(index_text)
        rows, sweeps, jobs = expected_rows(outdir, index, spec, table)
        seen, stale, streams = check_rows(events, index, spec, rows, sweeps, errors)
        faults = [values for kind, values in events if kind == "P" and values[1] == index]
        complete = spec["blocks"] * spec["ndm"] * ROWS * PARTS
        if spec["stall_job"] >= 0:
            grants = [values for kind, values in events if kind == "G" and values[1] == index]
            if len(faults) != 1 or len(grants) <= spec["stall_job"]:
                fail(errors, f"instance {index}: {len(faults)} plan faults after {len(grants)} grants")
            else:
                grant = grants[spec["stall_job"]]
                ends = [values[0] for kind, values in events if kind == "I" and grant[0] < values[0] <= faults[0][0]]
                start = ends[0] if ends else grant[0]
                job = jobs[spec["stall_job"] % len(jobs)]
                limit = tree.TIME_LIMIT_FACTOR * max(job.nominal, tree.K_BLOCK)
                if faults[0][2] != tree.RULE_TIME or faults[0][3] != job.first:
                    fail(errors, f"instance {index}: fault rule {faults[0][2]} entry {faults[0][3]}, "
                                 f"expected rule {tree.RULE_TIME} entry {job.first}")
                if faults[0][0] - start != limit:
                    fail(errors, f"instance {index}: limit fault {faults[0][0] - start} clocks after the "
                                 f"start, expected {limit}")
                print(f"instance {index}: stopped {faults[0][0] - start} clocks after its start "
                      f"({start - grant[0]} after its grant), 4 max(N, K_block) = {limit}")
        else:
            if faults:
                fail(errors, f"instance {index}: unexpected plan fault {faults[0]}")
            if len(seen) != complete:
                fail(errors, f"instance {index}: {len(seen)} row beats of the last stream, expected {complete}")
        if spec["restart_block"] >= 0 and streams != 1:
            fail(errors, f"instance {index}: {streams} restarts, expected 1")
        if spec["tree"]:
            lates = check_charges(events, index, jobs, errors) if spec["load"] == 0 else 0
            print(f"instance {index}: tree, {len(seen)} row beats checked, {stale} stale, "
                  f"{lates} late payments, {streams} restarts")
        else:
            print(f"instance {index}: direct, {len(seen)} row beats checked, {stale} stale")
    if errors:
        print(f"FAILED: {len(errors)} errors")
        sys.exit(1)
    print("PASSED")


if __name__ == "__main__":
    main()
