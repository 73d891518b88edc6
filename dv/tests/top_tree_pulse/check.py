#!/usr/bin/env python3
"""Tree pulse test: candidates against the integer model, recovery and S/N against the float model."""

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "top_search_pulse"))
sys.path.insert(0, HERE)

import gen  # noqa: E402
import tree_stim as ts  # noqa: E402
from tree_stim import io, search, ss  # noqa: E402

MAX_LOSS = 0.05
MAX_GAIN = 0.01
MAX_TRIALS = 1.0
READS = 40


def pulse_end(pulse, cfg, start):
    """Instance sample of the pulse's last frame at the top of the band."""
    return ss.pulse_sample(pulse, cfg, start)


def reach(setup):
    """Samples around a pulse's end within which a boxcar output belongs to the pulse."""
    return max(8, 2 * setup.width // setup.nt)


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    verdict = io.Verdict("top_tree_pulse")
    stim = gen.stimulus(seed)
    setup = stim.setup
    inst = stim.inst
    cfg = inst.cfg
    regs = io.read_regs(outdir)
    frames, _ = gen.model_stream(stim, seed)
    verdict.info(f"seed {seed}, width {setup.width} frames at M {setup.M}: {ts.describe(inst, setup.M)}")

    # Stream start, blocks and instance state
    verdict.section("state")
    start, samples, blocks = ts.check_start(verdict, regs, inst, setup.M, stim.frames, setup.nt)
    blocks = min(blocks, stim.blocks)

    # Ring against the model's normalized samples
    verdict.section("ring")
    ring, model_int, model_float = ts.check_ring(verdict, outdir, regs, inst, frames, start, stim.frames, blocks)

    # Integer model on the ring's samples, and the float and direct models on the stream
    exact = ts.tree_search(ring, inst.plan, cfg, blocks, integer=True)
    tree_int = ts.tree_search(model_int, inst.plan, cfg, blocks, integer=True)
    tree_float = ts.tree_search(model_float, inst.plan, cfg, blocks, integer=False)
    direct_blocks = (model_int.shape[0] - search.delay_max(cfg)) // search.BLOCK
    _, direct_rows, _ = ts.direct_search(model_int, cfg, stim.table, direct_blocks, integer=True)
    verdict.section("state")
    ts.check_instance_state(verdict, "instance 0", regs, "inst0_", exact.saturated)

    # Candidates against the integer model on the same ring samples
    verdict.section("candidates")
    found = ts.check_candidates(verdict, regs, exact, cfg, READS, samples)

    # One recovery per pulse
    recovered = 0
    misses = 0
    worst_trials = 0.0
    worst_loss = 0.0
    ratios = []
    for number, pulse in enumerate(stim.pulses):
        trial = stim.trials[number]
        end = pulse_end(pulse, cfg, start)
        span = reach(setup)
        best_float = ts.best_near(tree_float.rows, end, span, integer=False)
        best_int = ts.best_near(tree_int.rows, end, span, integer=True)
        best_direct = ts.best_near(direct_rows, end, span, integer=True)
        inside = [item for item in found if abs(item.sample - end) <= span]
        model_inside = [item for item in exact.result.queued if abs(item.sample - end) <= span]
        if best_float is None or best_int is None or best_direct is None:
            verdict.check(False, f"pulse {number}: outside the searched blocks", name="searched")
            continue
        verdict.info(f"pulse {number}: trial {trial:.2f}, t {end}, float tree DM {best_float[1]} t {best_float[2]} "
                     f"w {1 << best_float[3]} S/N {best_float[0]:.2f}, integer tree S/N {best_int[0]:.2f} DM "
                     f"{best_int[1]}, direct integer S/N {best_direct[0]:.2f} DM {best_direct[1]} t "
                     f"{best_direct[2]}")
        # Print the table line, the design's best candidate or else the integer model's best row
        tree_snr = max(item.snr for item in inside) if inside else best_int[0]
        verdict.info(f"pulse {number} table: tree S/N {tree_snr:.2f}, direct S/N {best_direct[0]:.2f}, ratio "
                     f"{tree_snr / best_direct[0]:.3f}{'' if inside else ' (integer model, no design candidate)'}")
        if not inside and not model_inside:
            misses += 1
            verdict.check(False, f"pulse {number}: target miss, no candidate within {span} samples of t {end} in "
                          f"the design or in the integer model on the same ring, whose best S/N there is "
                          f"{best_int[0]:.2f} at DM {best_int[1]}", name=f"found:pulse{number}")
            continue
        if not inside:
            verdict.check(False, f"pulse {number}: no design candidate within {span} samples of t {end}, the "
                          f"model has {[ss.describe(item) for item in model_inside]}", name="candidates")
            continue
        best = max(inside, key=lambda item: item.snr)
        ratio = best.snr / best_direct[0]
        ratios.append(ratio)
        loss = 1.0 - best.snr / best_float[0]
        trials = abs(best.dm - trial)
        worst_trials = max(worst_trials, trials)
        worst_loss = max(worst_loss, loss)
        verdict.info(f"pulse {number}: design {ss.describe(best)}, {trials:.2f} trials from its position, "
                     f"S/N {100 * loss:+.2f}% below the float tree, {ratio:.3f} of the direct search's S/N")
        verdict.check(best.sample >= 0 and abs(best.sample - end) <= max(1 << best.width_log2, span // 2),
                      f"pulse {number}: t {best.sample} at the top of the band, pulse end {end}, direct "
                      f"model t {best_direct[2]}", name="time")

        # A miss that the model on the design's own ring makes too is a target miss
        model_best = max(model_inside, key=lambda item: item.snr) if model_inside else None
        model_trials = abs(model_best.dm - trial) if model_best else None
        model_loss = 1.0 - model_best.snr / (1 << search.SNR_FRAC_BITS) / best_float[0] if model_best else None
        if trials <= MAX_TRIALS:
            recovered += 1
            verdict.check(True, f"pulse {number}: DM {best.dm} within one trial of {trial:.2f}")
        elif model_trials is not None and model_trials > MAX_TRIALS:
            misses += 1
            verdict.check(False, f"pulse {number}: target miss, DM {best.dm} is {trials:.2f} trials from "
                          f"{trial:.2f}, and the integer model on the same ring finds DM {model_best.dm}",
                          name=f"one_trial:pulse{number}")
        else:
            verdict.check(False, f"pulse {number}: DM {best.dm} is {trials:.2f} trials from {trial:.2f}, "
                          f"the model's DM {model_best.dm if model_best else None}", name="candidates")
        if loss <= MAX_LOSS:
            verdict.check(True, f"pulse {number}: S/N loss {100 * loss:.2f}% against the float tree")
        elif model_loss is not None and model_loss > MAX_LOSS:
            misses += 1
            verdict.check(False, f"pulse {number}: target miss, S/N loss {100 * loss:.2f}% against the float "
                          f"tree, the integer model's {100 * model_loss:.2f}%", name="snr_loss")
        else:
            verdict.check(False, f"pulse {number}: S/N loss {100 * loss:.2f}% against the float tree "
                          f"(limit {100 * MAX_LOSS:.0f}%)", name="snr_loss")
        verdict.check(loss >= -MAX_GAIN, f"pulse {number}: S/N {100 * -loss:+.2f}% above the float tree "
                      f"(limit +{100 * MAX_GAIN:.0f}%)", name="snr_gain")
    mean_ratio = sum(ratios) / len(ratios) if ratios else 0.0
    verdict.info(f"width {setup.width}: {recovered} of {len(stim.pulses)} pulses found within one trial, worst "
                 f"{worst_trials:.2f} trials, worst S/N loss {100 * worst_loss:.2f}% against the float tree, "
                 f"tree over direct S/N {', '.join(f'{r:.3f}' for r in ratios)} (mean {mean_ratio:.3f}), "
                 f"{misses} target misses that the integer model on the same ring makes too")
    verdict.finish()


if __name__ == "__main__":
    main()
