#!/usr/bin/env python3
"""Tree roots test: every trial's record after every block, and the candidates, against the model."""

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "top_search_pulse"))
sys.path.insert(0, HERE)

import gen  # noqa: E402
import tree_stim as ts  # noqa: E402
from tree_stim import io, search, ss  # noqa: E402


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    verdict = io.Verdict("top_tree_roots")
    stim = gen.stimulus(seed)
    inst = stim.inst
    cfg = inst.cfg
    regs = io.read_regs(outdir)
    frames, _ = gen.model_stream(stim, seed)
    verdict.info(f"seed {seed}: {ts.describe(inst, gen.M)}")
    verdict.info(f"root trials of the jobs: {[(group[0], group[-1]) for group in gen.root_trials(inst)]}")

    start, samples, blocks = ts.check_start(verdict, regs, inst, gen.M, stim.frames, gen.NT)
    blocks = min(blocks, stim.blocks)

    # Ring against the model, then the model run on the ring's samples
    model_int, _ = ts.stream_samples(frames, start, cfg, integer=True)
    memory = io.read_memory(os.path.join(outdir, "ring.txt"), search.BEAT_BYTES)
    ring, present = ts.ring_samples(memory, inst.base, inst.channels, search.BLOCK * blocks)
    verdict.check(present.all(), f"every ring tile of the {blocks} blocks present "
                  f"({int(present.sum())} of {present.size})")
    ts.compare_ring(verdict, "ring", ring, present, model_int)
    exact = ts.tree_search(ring, inst.plan, cfg, blocks, integer=True)
    ts.check_instance_state(verdict, "instance 0", regs, "inst0_", exact.saturated)

    # Records of every trial after every block
    ts.check_record_log(verdict, outdir, inst, exact.records)

    # Candidates, with the pulses found at their own trials
    found = ts.check_candidates(verdict, regs, exact, cfg, gen.READS, samples)
    # Rows labelled with another job's trials would move a pulse's candidate out of its job
    groups = gen.root_trials(inst)
    for number, pulse in enumerate(stim.pulses):
        end = ss.pulse_sample(pulse, cfg, start)
        trial = stim.trials[number]
        group = next(group for group in groups if group[0] <= trial <= group[-1])
        near = [item for item in found if abs(item.sample - end) <= 8]
        best = max(near, key=lambda item: item.snr) if near else None
        verdict.check(best is not None and group[0] <= best.dm <= group[-1],
                      f"pulse {number} at trial {trial:.2f}, t {end}, in the job of trials {group[0]} to "
                      f"{group[-1]}: {ss.describe(best) if best else 'no candidate'}")
    verdict.finish()


if __name__ == "__main__":
    main()
