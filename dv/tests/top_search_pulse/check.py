#!/usr/bin/env python3
"""Search pulse test: recovered DM, time and S/N against the floating-point model."""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import gen  # noqa: E402
import search_stim as ss  # noqa: E402
from search_stim import io, search  # noqa: E402

MAX_LOSS = 0.05
MAX_GAIN = 0.01
MAX_TRIALS = 1.0


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    verdict = io.Verdict("top_search_pulse")
    stim = gen.stimulus(seed)
    regs = io.read_regs(outdir)
    model, _ = ss.model_frames(seed, stim.config, stim.table, stim.pulses, stim.frames, stim.gains)

    # Stream start, block count and model runs of every instance
    verdict.section("state")
    runs = []
    for index, inst in enumerate(stim.insts):
        cfg = inst.cfg
        start = regs.get(f"inst{index}_START_FRAME")
        verdict.check(start is not None, f"instance {index}: START_FRAME read ({start})")
        if start is None:
            verdict.finish()
        blocks = ss.expected_blocks(stim.frames, cfg, start)
        state = regs.get(f"inst{index}_STATE", 0)
        verdict.check(state & ss.STATE_MASK == ss.STATE_RUNNING, f"instance {index} running (STATE {state:#x})")
        verdict.check(regs.get(f"inst{index}_BLOCK_COUNT") == blocks,
                      f"instance {index}: BLOCK_COUNT {regs.get(f'inst{index}_BLOCK_COUNT')}, expected {blocks}")
        _, rows_float, _, _ = ss.model_search(model, start, cfg, stim.table, integer=False, blocks=blocks)
        _, _, result_int, _ = ss.model_search(model, start, cfg, stim.table, integer=True, blocks=blocks)
        verdict.info(f"instance {index} for width {stim.widths[index]} (N_t {cfg.nt}, DMSTEP {cfg.dm_step}): "
                     f"F0 {start}, {blocks} blocks, {len(result_int.queued)} integer-model candidates")
        found, _ = ss.parse_candidates(regs, index, search.QUEUE_DEPTH)
        found = [item for item in found if any(item.words)]
        for item in found:
            verdict.info(f"instance {index} design candidate {ss.describe(item)}")
        runs.append((start, blocks, rows_float, result_int, found, set()))

    # One recovery per pulse, in the instance of its width
    worst_trials = 0.0
    worst_difference = 0.0
    recovered = 0
    for number, pulse in enumerate(stim.pulses):
        owner = stim.owners[number]
        cfg = stim.insts[owner].cfg
        start, blocks, rows_float, _, found, near = runs[owner]
        trial = ss.pulse_trial(pulse, cfg)
        sample = ss.pulse_sample(pulse, cfg, start)
        chosen = ss.pulse_rows(pulse, cfg, start)
        near.update(chosen)
        if chosen[-1] // search.ROWS >= blocks:
            verdict.check(False, f"pulse {number} reaches block {chosen[-1] // search.ROWS} of instance "
                          f"{owner}, past the searched blocks", name="searched")
            continue
        snr_float, dm_float, t_float, w_float = ss.float_best(rows_float, chosen)
        verdict.info(f"pulse {number}: width {pulse.width}, instance {owner}, trial {trial:.2f}, t {sample}, "
                     f"float model DM {dm_float} t {t_float} w {1 << w_float} S/N {snr_float:.2f}")
        inside = [item for item in found if item.sample // search.ROW in chosen]
        if not inside:
            verdict.check(False, f"pulse {number}: no design candidate in rows {chosen.start} to "
                          f"{chosen.stop - 1} of instance {owner}", name=f"found:pulse{number}")
            continue
        best = max(inside, key=lambda item: item.snr)
        difference = best.snr / snr_float - 1.0
        trials = abs(best.dm - trial)
        worst_trials = max(worst_trials, trials)
        worst_difference = max(worst_difference, abs(difference))
        recovered += trials <= MAX_TRIALS
        verdict.info(f"pulse {number}: design {ss.describe(best)}, S/N {100 * difference:+.2f}% against "
                     f"the float model")
        verdict.check(trials <= MAX_TRIALS,
                      f"pulse {number}: DM {best.dm} is {trials:.2f} trials from the pulse's trial "
                      f"position {trial:.2f} (limit {MAX_TRIALS:.0f}, float model DM {dm_float} at "
                      f"{abs(dm_float - trial):.2f})", name=f"one_trial:pulse{number}")
        verdict.check(abs(best.sample - t_float) <= 1 << max(best.width_log2, w_float),
                      f"pulse {number}: t {best.sample} near the float model's {t_float}", name="time")
        verdict.check(difference >= -MAX_LOSS,
                      f"pulse {number}: S/N {100 * difference:+.2f}% against the float model (limit "
                      f"-{100 * MAX_LOSS:.0f}%)", name="snr_loss")
        verdict.check(difference <= MAX_GAIN,
                      f"pulse {number}: S/N {100 * difference:+.2f}% against the float model (limit "
                      f"+{100 * MAX_GAIN:.0f}%)", name="snr_gain")
    verdict.info(f"{recovered} of {len(stim.pulses)} pulses within one trial, worst DM offset "
                 f"{worst_trials:.2f} trials, worst S/N difference {100 * worst_difference:.2f}%")

    # Match every candidate, noise peaks included, with the integer model
    verdict.section("candidates")
    for index, (start, _, _, result_int, found, near) in enumerate(runs):
        cfg = stim.insts[index].cfg
        stray = [item for item in found if item.sample // search.ROW not in near]
        verdict.info(f"instance {index}: {len(stray)} design candidates outside the rows of its pulses")
        ss.match_sets(verdict, f"instance {index} candidates", found, result_int.queued,
                      cfg.snr_thresh / (1 << search.SNR_FRAC_BITS))
        verdict.check(regs.get(f"inst{index}_QUEUE_DROP_COUNT") == 0, f"instance {index}: no queue drops",
                      name="counters")
        excised = ss.model_excised(model, start, cfg)
        value = regs.get(f"inst{index}_EXCISED_COUNT")
        verdict.check(value == excised, f"instance {index}: EXCISED_COUNT {value}, model {excised}",
                      name="counters")
    verdict.finish()


if __name__ == "__main__":
    main()
