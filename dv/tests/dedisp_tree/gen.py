#!/usr/bin/env python3
"""Scenario, filterbank rings and tree plans for the engine's tree job test."""

import json
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from cor_model import search, tree, tree_plan  # noqa: E402

NUM_INST = 4
M = 256
MODE_CODE = 0
WINDOW_SHIFT = 28
RING_SAMPLES = search.RING_SAMPLES


def inst(tree_mode, ndm, nf, blocks, load=0, dm0=0, step=256, restart_block=-1, stall_job=-1, restart_roots=0):
    """One instance: mode, trials, N_f, blocks, load, grid, the block of a
    restart, while a row write waits or while root rows leave, and the tree
    job whose reads stall past the time limit."""
    return {"tree": int(tree_mode), "ndm": ndm, "nf": nf, "blocks": blocks, "load": load, "dm0": dm0,
            "step": step, "restart_block": restart_block, "stall_job": stall_job, "restart_roots": restart_roots}


# Seed 1: a tree instance alone, with more than 64 roots, on zero load so that
# its credit moves only by charges and late payments. Seed 2: a tree and a
# direct instance. Seed 3: a restart of a tree instance while its row writes
# are in flight. Seed 4: a tree job whose reads stall past four K_block.
# Seed 5: a restart of a tree instance while its root rows leave. Seed 6: a
# tree instance alone on zero load whose block ends with a job of one root,
# which takes longer than its charge of K_root and pays late.
SCENARIOS = {
    1: {"latency": 100, "instances": {1: inst(True, 150, 8, 3)}},
    2: {"latency": 60, "instances": {0: inst(False, 8, 16, 3, load=1 << 20, step=512),
                                     2: inst(True, 20, 8, 3)}},
    3: {"latency": 80, "instances": {1: inst(True, 40, 8, 3, restart_block=1),
                                     3: inst(False, 4, 16, 4, load=1 << 19, step=256)}},
    4: {"latency": 100, "instances": {0: inst(False, 6, 16, 4, load=1 << 20, step=1024),
                                      3: inst(True, 20, 8, 3, stall_job=2)}},
    5: {"latency": 60, "instances": {2: inst(True, 150, 8, 3, restart_block=1, restart_roots=1)}},
    6: {"latency": 100, "instances": {1: inst(True, 129, 8, 3)}},
}


def beat_lines(base_beat, data):
    """Memory lines 'beat address, 512-bit word' of a byte image from a beat address."""
    data = bytes(data) + bytes(-len(data) % 64)
    lines = []
    for k in range(0, len(data), 64):
        word = data[k:k + 64][::-1].hex()
        lines.append(f"{base_beat + k // 64:x} {word}")
    return lines


def ring_image(samples):
    """Ring bytes of one instance: tile row r, group q holds channels 4q..4q+3."""
    channels = samples.shape[0]
    tiles = samples.reshape(channels // 4, 4, RING_SAMPLES // 16, 16)
    return tiles.transpose(2, 0, 1, 3).astype(np.int8).tobytes()


def main():
    outdir = Path(sys.argv[1])
    seed = int(sys.argv[2])
    outdir.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(4200 + seed)
    scenario = SCENARIOS[seed]
    table = tree_plan.band_table(M)

    config = [f"{MODE_CODE} {scenario['latency']}"]
    memory = []
    plans = {}
    for index in range(NUM_INST):
        spec = scenario["instances"].get(index)
        if spec is None:
            config.append(f"{index} 0 0 0 0 0 1 0 0 0 0 0 0 -1 -1 0")
            continue
        channels = M // spec["nf"]
        base = index + 1 << WINDOW_SHIFT
        # Every ring position holds data, so leaves that reach before the
        # stream read stale samples that the engine must zero
        samples = rng.integers(-128, 128, size=(channels, RING_SAMPLES), dtype=np.int64)
        memory += beat_lines(base >> 6, ring_image(samples))
        np.save(outdir / f"ring{index}.npy", samples)
        plan_offset = state_offset = entries = 0
        if spec["tree"]:
            plan = tree_plan.plan_for(table, spec["nf"], spec["ndm"])
            placed = plan.layout()
            plan_offset, state_offset, entries = placed.plan_offset, placed.state_offset, plan.count
            memory += beat_lines((base + plan_offset) >> 6, plan.image())
            plans[index] = {"sweeps": plan.root_sweeps(), "entries": entries,
                            "jobs": [[job.first, job.count, job.roots, job.nominal]
                                     for job in tree.split_jobs(plan.count, spec["ndm"])]}
            print(f"instance {index}: tree plan of {entries} entries for {channels} channels, "
                  f"{spec['ndm']} trials, {len(plans[index]['jobs'])} jobs per block")
        config.append(f"{index} 1 {spec['tree']} {spec['ndm']} {spec['dm0']} {spec['step']} {spec['nf']} "
                      f"{spec['blocks']} {spec['load']} {plan_offset} {state_offset} {entries} {channels} "
                      f"{spec['restart_block']} {spec['stall_job']} {spec['restart_roots']}")

    (outdir / "config.txt").write_text("\n".join(config) + "\n")
    (outdir / "mem.txt").write_text("\n".join(memory) + "\n")
    (outdir / "delay.hex").write_text("\n".join(f"{int(value):04x}" for value in table) + "\n")
    (outdir / "scenario.json").write_text(json.dumps({"seed": seed, "instances": scenario["instances"],
                                                      "plans": plans}))
    print(f"seed {seed}: {len(memory)} memory beats written")


if __name__ == "__main__":
    main()
