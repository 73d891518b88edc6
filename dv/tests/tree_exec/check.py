#!/usr/bin/env python3
"""Check the tree executor's rows, roots, faults and job ends against the model."""

import json
import sys
from pathlib import Path

import numpy as np

from cor_model import tree, tree_exec

BLOCK = 256
LANES = 64
SLOT_BYTES = tree.SLOT_BYTES
ACC_MASK = (1 << 20) - 1


class Checker:
    def __init__(self):
        self.errors = 0

    def fail(self, text):
        self.errors += 1
        if self.errors <= 60:
            print(f"check: error: {text}")


def read_log(path):
    """Log records by kind, in log order."""
    records = []
    for line in path.read_text().splitlines():
        if line:
            records.append(line.split())
    return records


def slot_bytes(values):
    """512-byte slot of 256 samples, 16-bit little-endian."""
    return np.asarray(values, dtype=np.int64).astype("<i2").tobytes()


def beats_bytes(words):
    """Bytes of 512-bit beats written as hex, most significant byte first."""
    return b"".join(bytes.fromhex(word)[::-1] for word in words)


class StreamModel:
    """Expected writes, roots and saturations of one stream from the model's executor.

    A plan that breaks a rule runs only up to its faulting entry in block 0.
    """

    def __init__(self, outdir, scenario, number):
        stream = scenario["streams"][number]
        plan = scenario["plans"][stream["plan"]]
        self.stream = stream
        self.plan = plan
        self.inst = stream["inst"]
        entries = tree.decode_plan((outdir / f"plan{stream['plan']}.bin").read_bytes())
        self.entries = entries
        channels = plan["channels"]
        ndm = plan["ndm"]
        count = len(entries)
        self.fault = tuple(plan["fault"]) if plan["fault"] else None
        blocks = stream["blocks"]
        run_ndm = ndm
        if self.fault:
            limit = self.fault[0]
            run_ndm = max(0, limit - (count - ndm))
            entries = entries[:limit]
            blocks = 1
        self.run_entries = entries
        samples = np.load(outdir / f"leaf{self.inst}.npy")[:, :channels]
        flags = np.load(outdir / f"sk{self.inst}.npy")[:, :channels]
        window = np.arange(samples.shape[0]) >> (8 + stream["sk_code"])
        leaves = np.where(flags[window], 0, samples)
        self.writes = []
        self.write_block = []
        self.roots = []
        self.saturated = []
        self.images = []
        engine = tree_exec.TreeExecutor(entries, channels, run_ndm)
        first_root = len(entries) - run_ndm
        jobs = tree.split_jobs(count, ndm)
        last_root = {job.first + job.count - 1 for job in jobs if job.roots}
        for block in range(blocks):
            roots = engine.run_block(leaves, block)
            self.saturated.append(engine.saturated)
            self.images.append((engine.memory.copy(), list(engine.owner)))
            for index, entry in enumerate(entries):
                if entry.root:
                    trial = index - first_root
                    for row in range(4):
                        sums = [int(v) & ACC_MASK for v in roots[trial, 64 * row:64 * row + 64]]
                        self.roots.append((block, trial, row, entry.sweep,
                                           int(row == 3 and index in last_root),
                                           int(row == 3 and index == count - 1), sums, index))
                else:
                    slot = entry.row + block % (1 << entry.ring)
                    address = stream["state_addr"] + SLOT_BYTES * slot
                    self.writes.append((address, slot_bytes(engine.memory[slot]), block, index))
        self.jobs = jobs


def main():
    outdir = Path(sys.argv[1])
    scenario = json.loads((outdir / "scenario.json").read_text())
    checker = Checker()
    log_path = outdir / "log.txt"
    if not log_path.is_file():
        print("check: no log from the testbench")
        return 1
    records = read_log(log_path)
    if not records or records[-1][0] != "Z":
        checker.fail("the testbench log does not end with its summary line")
    streams = scenario["streams"]
    models = [StreamModel(outdir, scenario, n) for n in range(len(streams))]
    rate = scenario["global"]["rate"]

    # Group the log by stream
    state = {n: "none" for n in range(len(streams))}
    accepted = {n: [] for n in range(len(streams))}
    landed = {}
    landed_order = []
    refused = set()
    refused_reads = []
    write_errors = []
    withdrawn = []
    roots = {n: [] for n in range(len(streams))}
    faults = {n: [] for n in range(len(streams))}
    fault_outputs = {n: [] for n in range(len(streams))}
    sats = {n: 0 for n in range(len(streams))}
    ends = {n: [] for n in range(len(streams))}
    grants = {n: [] for n in range(len(streams))}
    errors_seen = {n: 0 for n in range(len(streams))}
    cut_reason = {n: None for n in range(len(streams))}
    kill_cycle = {n: None for n in range(len(streams))}
    reset_cycle = None
    for rec in records:
        kind = rec[0]
        if kind == "G":
            grants[int(rec[2])].append([int(v) for v in rec[1:]])
        elif kind == "D":
            state[int(rec[3])] = "done"
        elif kind == "K":
            state[int(rec[3])] = "cut"
            cut_reason[int(rec[3])] = rec[4]
            kill_cycle[int(rec[3])] = int(rec[1])
        elif kind == "X":
            reset_cycle = int(rec[1])
            for n in state:
                if state[n] == "none" and not streams[n]["after_reset"] and grants[n]:
                    state[n] = "cut"
                    cut_reason[n] = "reset"
                    kill_cycle[n] = reset_cycle
        elif kind == "A":
            accepted[int(rec[3])].append((int(rec[2]), int(rec[5], 16), int(rec[6])))
        elif kind == "F":
            refused.add(int(rec[2]))
        elif kind == "r":
            if int(rec[5]) == 0:
                refused_reads.append((int(rec[1]), int(rec[2])))
        elif kind == "W":
            landed[int(rec[2])] = (int(rec[3]), int(rec[5], 16), beats_bytes(rec[6:]))
            landed_order.append(int(rec[2]))
        elif kind == "R":
            stream = int(rec[3])
            if stream < 0:
                checker.fail(f"root row at cycle {rec[1]} of instance {rec[2]} before any grant")
                continue
            fields = [int(v) for v in rec[4:10]]
            sums = [int(v, 16) for v in rec[10:]]
            roots[stream].append((int(rec[1]), *fields, sums))
        elif kind == "P":
            faults[int(rec[3])].append((int(rec[1]), int(rec[4]), int(rec[5])))
        elif kind == "O":
            if int(rec[3]) >= 0:
                fault_outputs[int(rec[3])].append(int(rec[1]))
        elif kind == "S":
            sats[int(rec[3])] += int(rec[4])
        elif kind == "E":
            stream = int(rec[3])
            if stream < 0:
                checker.fail(f"job end at cycle {rec[1]} of instance {rec[2]} with no job granted")
                continue
            ends[stream].append([int(v) for v in rec[1:]])
        elif kind == "e":
            pass
        elif kind == "V":
            withdrawn.append((int(rec[1]), int(rec[2])))
        elif kind == "k":
            if rec[3] == "write":
                write_errors.append((int(rec[1]), int(rec[2])))
        elif kind == "!":
            checker.fail("testbench: " + " ".join(rec[2:]))
    for n in state:
        if state[n] == "none" and grants[n]:
            checker.fail(f"stream {n} was granted jobs but neither ended nor was cut")

    # Every stream against its model
    for n, model in enumerate(models):
        stream = streams[n]
        plan = model.plan
        tag = f"stream {n} (instance {stream['inst']}, plan {stream['plan']})"
        if not grants[n]:
            if stream["after_reset"] == 0 or reset_cycle is not None:
                checker.fail(f"{tag} never ran")
            continue
        expected_fault = model.fault
        limit_job = stream["limit_job"]
        window_short = stream["window"] < (1 << 24)
        complete = state[n] == "done"
        print(f"check: {tag}: {plan['name']}, {len(grants[n])} jobs granted, {len(accepted[n])} row writes, "
              f"{len(roots[n]) // 4} root trials, outcome {state[n]}"
              + (f" ({cut_reason[n]})" if cut_reason[n] else ""))

        # Row writes: in plan order, each with the model's data
        for k, (idx, address, passed) in enumerate(accepted[n]):
            if k >= len(model.writes):
                checker.fail(f"{tag}: write {k} at {address:#x} beyond the plan's rows")
                break
            want_address, want_data, block, entry = model.writes[k]
            if address != want_address:
                checker.fail(f"{tag}: write {k} at {address:#x}, expected {want_address:#x} "
                             f"(block {block}, entry {entry})")
                break
            if idx in landed:
                if landed[idx][2] != want_data:
                    checker.fail(f"{tag}: row of entry {entry}, block {block} written with wrong data")
            elif idx not in refused and passed:
                checker.fail(f"{tag}: write {k} of entry {entry} was never answered")
        if complete and len(accepted[n]) != len(model.writes):
            checker.fail(f"{tag}: {len(accepted[n])} row writes, the model writes {len(model.writes)}")

        # Root rows: in trial order, with the model's sums
        differing = []
        extension = 0
        for k, got in enumerate(roots[n]):
            if k >= len(model.roots):
                checker.fail(f"{tag}: root row {k} beyond the plan's roots")
                break
            cycle, block, trial, row, sweep, last_job, last_block, sums = got
            want = model.roots[k]
            if (block, trial, row, sweep, last_job, last_block) != want[:6]:
                checker.fail(f"{tag}: root row {k} at cycle {cycle} is block {block} trial {trial} row {row} "
                             f"sweep {sweep} last {last_job}{last_block}, expected block {want[0]} trial "
                             f"{want[1]} row {want[2]} sweep {want[3]} last {want[4]}{want[5]}")
                break
            if sums != want[6]:
                lanes = [lane for lane in range(LANES) if sums[lane] != want[6][lane]]
                differing.append((block, trial, row, lanes[0], sums[lanes[0]], want[6][lanes[0]]))
                # Tell apart a sample whose sign is not extended past bit 15
                extension += all(sums[lane] == want[6][lane] & 0xFFFF and want[6][lane] >> 15 == 0x1F
                                 for lane in lanes)
        if differing:
            block, trial, row, lane, got_sum, want_sum = differing[0]
            checker.fail(f"{tag}: {len(differing)} of {len(roots[n])} root rows differ from the model, "
                         f"first block {block} trial {trial} row {row} lane {lane}: {got_sum:05x} against "
                         f"{want_sum:05x}; in {extension} of them every wrong lane is a negative sample "
                         f"not sign-extended past bit 15")
        if complete and len(roots[n]) != len(model.roots):
            checker.fail(f"{tag}: {len(roots[n])} root rows, the model gives {len(model.roots)}")

        # Jobs that ended in full before any kill have every row and root
        done_entries = 0
        for end in ends[n]:
            cycle, _, _, block, job, grant, charge, clocks, limit = end
            spec = model.jobs[job]
            stops = [c for c in [kill_cycle[n]] + fault_outputs[n] + [f[0] for f in faults[n]] if c is not None]
            if limit or stops and cycle >= min(stops):
                continue
            if expected_fault and spec.first + spec.count > expected_fault[0]:
                continue
            done_entries = max(done_entries, block * plan["count"] + spec.first + spec.count)
        need_writes = sum(1 for w in model.writes if w[2] * plan["count"] + w[3] < done_entries)
        need_roots = sum(1 for r in model.roots if r[0] * plan["count"] + r[7] < done_entries)
        if len(accepted[n]) < need_writes or len(roots[n]) < need_roots:
            checker.fail(f"{tag}: jobs that ended leave {need_writes} rows and {need_roots} root rows, "
                         f"{len(accepted[n])} and {len(roots[n])} came")

        # Job ends: clocks from the grant, the limit flag, and the charge
        block_clocks = {}
        block_charge = {}
        for end in ends[n]:
            cycle, _, _, block, job, grant, charge, clocks, limit = end
            spec = model.jobs[job]
            elapsed = cycle - grant
            if kill_cycle[n] is not None and cycle > kill_cycle[n]:
                continue
            if abs(elapsed - clocks) > 1:
                checker.fail(f"{tag}: job {job} of block {block} reports {clocks} clocks, {elapsed} passed")
            stop = tree.TIME_LIMIT_FACTOR * max(charge, tree.K_BLOCK)
            if limit and clocks != stop:
                checker.fail(f"{tag}: job {job} of block {block} stopped at {clocks} clocks, limit {stop}")
            if not limit and clocks >= stop:
                checker.fail(f"{tag}: job {job} of block {block} ran {clocks} clocks past its limit {stop}")
            if rate:
                print(f"check: {tag}: block {block} job {job}: {spec.count} entries ({spec.roots} roots), "
                      f"{clocks} clocks against a charge of {charge}, {clocks / spec.count:.1f} per entry")
                block_clocks[block] = block_clocks.get(block, 0) + clocks
                block_charge[block] = block_charge.get(block, 0) + charge
        # The nominal charge holds for each block, the sum over its jobs
        for block in sorted(block_clocks):
            verdict = "within" if block_clocks[block] <= block_charge[block] else "OVER"
            print(f"check: {tag}: block {block}: {block_clocks[block]} clocks against a charge of "
                  f"{block_charge[block]}, {block_clocks[block] / plan['count']:.1f} clocks per entry, {verdict}")
            if block_clocks[block] > block_charge[block]:
                checker.fail(f"{tag}: block {block} took {block_clocks[block]} clocks, charge {block_charge[block]}")
        if complete and len(ends[n]) != len(grants[n]):
            checker.fail(f"{tag}: {len(grants[n])} jobs granted, {len(ends[n])} ended")

        # Plan faults and fault outputs
        if expected_fault:
            index, rule = expected_fault
            if len(faults[n]) != 1 or faults[n][0][1:] != (rule, index):
                checker.fail(f"{tag}: plan faults {faults[n]}, expected rule {rule} at entry {index}")
            else:
                print(f"check: {tag}: plan fault rule {rule} at entry {index} as expected")
        elif limit_job:
            grant = grants[n][limit_job - 1] if len(grants[n]) >= limit_job else None
            limited = [end for end in ends[n] if end[8]]
            if grant is None:
                checker.fail(f"{tag}: the job that should meet the limit was never granted")
            else:
                first = grant[5]
                if len(faults[n]) != 1 or faults[n][0][1:] != (tree.RULE_TIME, first):
                    checker.fail(f"{tag}: plan faults {faults[n]}, expected rule 6 at entry {first}")
                if len(limited) != 1 or limited[0][5] != grant[0]:
                    checker.fail(f"{tag}: job ends with the limit flag {limited}, expected the job granted "
                                 f"at cycle {grant[0]}")
                else:
                    print(f"check: {tag}: job at entry {first} stopped after {limited[0][7]} clocks with "
                          f"charge {grant[8]}, plan fault {faults[n]}")
        elif faults[n]:
            checker.fail(f"{tag}: unexpected plan faults {faults[n]}")
        if window_short:
            refused_here = [idx for idx, _, passed in accepted[n] if not passed]
            kind = "read" if stream["refused_read"] else "write"
            if stream["refused_read"]:
                start = grants[n][0][0]
                stop = kill_cycle[n] if kill_cycle[n] is not None else start
                reads_here = [cycle for cycle, inst in refused_reads
                              if inst == stream["inst"] and start <= cycle <= stop]
                if not reads_here:
                    checker.fail(f"{tag}: the read outside the window was never issued")
                if refused_here:
                    checker.fail(f"{tag}: a write outside the window was issued before the refused read")
            elif not refused_here:
                checker.fail(f"{tag}: the write outside the window was never issued")
            if not fault_outputs[n]:
                checker.fail(f"{tag}: no fault output for the refused {kind}")
            if state[n] != "cut":
                checker.fail(f"{tag}: the instance did not stop at the refused {kind}")
        if stream["err_job"] and state[n] == "cut" and not fault_outputs[n]:
            checker.fail(f"{tag}: no fault output for the read error")
        if stream["werr_job"]:
            start = grants[n][0][0]
            stop = kill_cycle[n] if kill_cycle[n] is not None else start
            if not [cycle for cycle, inst in write_errors if inst == stream["inst"] and start <= cycle <= stop]:
                checker.fail(f"{tag}: no write error was given")
            if not fault_outputs[n]:
                checker.fail(f"{tag}: no fault output for the write error")
            if state[n] != "cut":
                checker.fail(f"{tag}: the instance did not stop at the write error")
        if stream["kill_leaf"]:
            if cut_reason[n] != "leaf-wait":
                checker.fail(f"{tag}: no kill met a waiting leaf load")
            elif (kill_cycle[n], stream["inst"]) not in withdrawn:
                checker.fail(f"{tag}: the leaf load that waited at the kill was not withdrawn")
            else:
                print(f"check: {tag}: leaf load withdrawn at the kill in cycle {kill_cycle[n]}")
        if not (expected_fault or limit_job or window_short or stream["err_job"] or stream["werr_job"]) and \
                fault_outputs[n]:
            checker.fail(f"{tag}: fault output at cycle {fault_outputs[n][0]} with no fault")

        # Saturated samples
        if complete:
            want = model.saturated[-1]
            if sats[n] != want:
                checker.fail(f"{tag}: {sats[n]} saturated samples, the model counts {want}")
            else:
                print(f"check: {tag}: {want} saturated samples as the model")

    # State area images at the end of each block, from the writes in landing order
    memory = {}
    position = {}
    for n, model in enumerate(models):
        for k, (idx, _, _) in enumerate(accepted[n]):
            position[idx] = (n, k)
    blocks_checked = 0
    for idx in landed_order:
        _, address, data = landed[idx]
        memory[address] = data
        if idx not in position:
            continue
        n, k = position[idx]
        model = models[n]
        if k >= len(model.writes):
            continue
        block = model.writes[k][2]
        last_of_block = k + 1 == len(model.writes) or model.writes[k + 1][2] != block
        if not last_of_block or model.fault:
            continue
        values, owner = model.images[block]
        state_addr = streams[n]["state_addr"]
        wrong = [slot for slot, who in enumerate(owner)
                 if who is not None and memory.get(state_addr + SLOT_BYTES * slot) != slot_bytes(values[slot])]
        if wrong:
            checker.fail(f"stream {n}: state area after block {block} differs from the model in "
                         f"{len(wrong)} slots, first {wrong[0]}")
        blocks_checked += 1
    print(f"check: {blocks_checked} block images of state areas compared")

    if checker.errors:
        print(f"check: FAILED with {checker.errors} errors")
        return 1
    print("check: PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
