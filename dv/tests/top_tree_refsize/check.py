#!/usr/bin/env python3
"""Tree reference size test: records, candidates and recovery against the model."""

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "top_search_pulse"))
sys.path.insert(0, HERE)

import gen  # noqa: E402
import tree_stim as ts  # noqa: E402
from tree_stim import io, ss  # noqa: E402

MAX_LOSS = 0.05
MAX_TRIALS = 1.0


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    verdict = io.Verdict("top_tree_refsize")
    stim = gen.stimulus(seed)
    inst = stim.inst
    cfg = inst.cfg
    regs = io.read_regs(outdir)
    frames, _ = gen.model_stream(stim, seed)
    verdict.info(f"seed {seed}: {ts.describe(inst, gen.M)}")

    # Stream start, blocks and load
    start, samples, blocks = ts.check_start(verdict, regs, inst, gen.M, stim.frames, stim.nt)
    verdict.check(blocks >= 3, f"{blocks} blocks searched, at least 3")
    blocks = min(blocks, stim.blocks)

    # Ring against the model's normalized samples
    ring, model_int, model_float = ts.check_ring(verdict, outdir, regs, inst, frames, start, stim.frames, blocks)

    # Integer model on the ring's samples, and the integer and float models on the stream
    exact = ts.tree_search(ring, inst.plan, cfg, blocks, integer=True)
    tree_int = ts.tree_search(model_int, inst.plan, cfg, blocks, integer=True)
    tree_float = ts.tree_search(model_float, inst.plan, cfg, blocks, integer=False)
    ts.check_instance_state(verdict, "instance 0", regs, "inst0_", exact.saturated)

    # Records of every trial after every block
    ts.check_record_log(verdict, outdir, inst, exact.records)

    # Candidates against the integer model on the same ring samples
    found = ts.check_candidates(verdict, regs, exact, cfg, gen.READS, samples)

    # Each pulse within one trial of its position and 5% of the float tree
    span = 8
    for number, pulse in enumerate(stim.pulses):
        trial = stim.trials[number]
        end = ss.pulse_sample(pulse, cfg, start)
        best_float = ts.best_near(tree_float.rows, end, span, integer=False)
        best_int = ts.best_near(tree_int.rows, end, span, integer=True)
        if best_float is None or best_int is None:
            verdict.check(False, f"pulse {number}: outside the searched blocks")
            continue
        verdict.info(f"pulse {number}: trial {trial:.2f}, t {end}, float tree DM {best_float[1]} t {best_float[2]} "
                     f"w {1 << best_float[3]} S/N {best_float[0]:.2f}, integer tree DM {best_int[1]} "
                     f"S/N {best_int[0]:.2f}")
        inside = [item for item in found if abs(item.sample - end) <= span]
        if not inside:
            verdict.check(False, f"pulse {number}: no design candidate within {span} samples of t {end}")
            continue
        best = max(inside, key=lambda item: item.snr)
        trials = abs(best.dm - trial)
        loss = 1.0 - best.snr / best_float[0]
        verdict.info(f"pulse {number}: design {ss.describe(best)}, {trials:.2f} trials from its position, "
                     f"S/N {100 * loss:+.2f}% below the float tree")
        verdict.check(best.sample >= 0 and abs(best.sample - end) <= max(1 << best.width_log2, span // 2),
                      f"pulse {number}: t {best.sample} at the top of the band, pulse end {end}")
        verdict.check(trials <= MAX_TRIALS, f"pulse {number}: DM {best.dm} within one trial of {trial:.2f}")
        verdict.check(loss <= MAX_LOSS, f"pulse {number}: S/N loss {100 * loss:.2f}% against the float tree "
                      f"(limit {100 * MAX_LOSS:.0f}%)")
    verdict.finish()


if __name__ == "__main__":
    main()
