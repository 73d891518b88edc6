#!/usr/bin/env python3
"""Search pulse test: recovered DM, time and S/N against the floating-point model."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import gen  # noqa: E402
import search_stim as ss  # noqa: E402
from search_stim import io, search  # noqa: E402

MAX_DIFFERENCE = 0.05
MAX_TRIALS = 1.0


def pulse_rows(pulse, cfg, start):
    """Rows of 64 samples whose boxcar outputs can hold the pulse's peak.

    The rows span half the pulse width either side of the pulse's last
    sample, so that the design and the model are measured over the same
    rows and the rows of two pulses never meet.
    """
    end = ss.pulse_sample(pulse, cfg, start)
    half = max(1, pulse.width // cfg.nt // 2)
    return range((end - half) // search.ROW, (end + half) // search.ROW + 1)


def float_best(rows, chosen):
    """Largest float S/N over every trial and width of the chosen rows, as (snr, dm, sample, width_log2)."""
    best = None
    for row in chosen:
        snr, place = rows[row // search.ROWS]
        part = snr[:, row % search.ROWS, :]
        index = np.unravel_index(int(np.argmax(part)), part.shape)
        value = float(part[index])
        if best is None or value > best[0]:
            best = (value, int(index[0]), int(place[index[0], row % search.ROWS, index[1]]), int(index[1]))
    return best


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    verdict = io.Verdict("top_search_pulse")
    inst, config, table, pulses, frames = gen.stimulus(seed)
    cfg = inst.cfg
    regs = io.read_regs(outdir)

    # Stream start and block count
    start = regs.get(f"inst{gen.INDEX}_START_FRAME")
    verdict.check(start is not None, f"START_FRAME read ({start})")
    if start is None:
        verdict.finish()
    blocks = ss.expected_blocks(frames, cfg, start)
    state = regs.get(f"inst{gen.INDEX}_STATE", 0)
    verdict.check(state & ss.STATE_MASK == ss.STATE_RUNNING, f"instance running (STATE {state:#x})")
    verdict.check(regs.get(f"inst{gen.INDEX}_BLOCK_COUNT") == blocks,
                  f"BLOCK_COUNT {regs.get(f'inst{gen.INDEX}_BLOCK_COUNT')}, expected {blocks}")

    # Model runs, floating point and integer
    model, _ = ss.model_frames(seed, config, table, pulses, frames)
    _, rows_float, _, _ = ss.model_search(model, start, cfg, table, integer=False, blocks=blocks)
    _, _, result_int, _ = ss.model_search(model, start, cfg, table, integer=True, blocks=blocks)
    verdict.info(f"F0 {start}, {blocks} blocks, {len(result_int.queued)} integer-model candidates")

    found, _ = ss.parse_candidates(regs, gen.INDEX, search.QUEUE_DEPTH)
    found = [item for item in found if any(item.words)]
    for item in found:
        verdict.info(f"design candidate {ss.describe(item)}")

    # One recovery per pulse
    worst_trials = 0.0
    worst_difference = 0.0
    near = set()
    for number, pulse in enumerate(pulses):
        trial = ss.pulse_trial(pulse, cfg)
        sample = ss.pulse_sample(pulse, cfg, start)
        chosen = pulse_rows(pulse, cfg, start)
        near.update(chosen)
        if chosen[-1] // search.ROWS >= blocks:
            verdict.check(False, f"pulse {number} reaches block {chosen[-1] // search.ROWS}, past the "
                          f"searched blocks")
            continue
        snr_float, dm_float, t_float, w_float = float_best(rows_float, chosen)
        verdict.info(f"pulse {number}: width {pulse.width}, trial {trial:.2f}, t {sample}, float model "
                     f"DM {dm_float} t {t_float} w {1 << w_float} S/N {snr_float:.2f}")
        inside = [item for item in found if item.sample // search.ROW in chosen]
        if not inside:
            verdict.check(False, f"pulse {number}: no design candidate in rows {chosen.start} to "
                          f"{chosen.stop - 1}")
            continue
        best = max(inside, key=lambda item: item.snr)
        difference = best.snr / snr_float - 1.0
        trials = abs(best.dm - trial)
        worst_trials = max(worst_trials, trials)
        worst_difference = max(worst_difference, abs(difference))
        verdict.info(f"pulse {number}: design {ss.describe(best)}, S/N {100 * difference:+.2f}% against "
                     f"the float model")
        verdict.check(trials <= MAX_TRIALS,
                      f"pulse {number}: DM {best.dm} is {trials:.2f} trials from the pulse's trial "
                      f"position {trial:.2f} (limit {MAX_TRIALS:.0f}, float model DM {dm_float} at "
                      f"{abs(dm_float - trial):.2f})")
        verdict.check(abs(best.sample - t_float) <= 1 << max(best.width_log2, w_float),
                      f"pulse {number}: t {best.sample} near the float model's {t_float}")
        verdict.check(abs(difference) <= MAX_DIFFERENCE,
                      f"pulse {number}: S/N {100 * difference:+.2f}% against the float model (limit "
                      f"{100 * MAX_DIFFERENCE:.0f}% either way)")
    verdict.info(f"worst DM offset {worst_trials:.2f} trials, worst S/N difference "
                 f"{100 * worst_difference:.2f}% over {len(pulses)} pulses")

    # Match every candidate, noise peaks included, with the integer model
    stray = [item for item in found if item.sample // search.ROW not in near]
    verdict.info(f"{len(stray)} design candidates outside the rows of the pulses")
    ss.match_sets(verdict, "candidates", found, result_int.queued, cfg.snr_thresh / (1 << search.SNR_FRAC_BITS))
    verdict.check(regs.get(f"inst{gen.INDEX}_QUEUE_DROP_COUNT") == 0, "no queue drops")
    excised = ss.model_excised(model, start, cfg)
    value = regs.get(f"inst{gen.INDEX}_EXCISED_COUNT")
    verdict.check(value == excised, f"EXCISED_COUNT {value}, model {excised}")
    verdict.finish()


if __name__ == "__main__":
    main()
