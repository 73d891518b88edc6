#!/usr/bin/env python3
"""Search pulse test: recovered DM, time and S/N loss against the floating-point model."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import gen  # noqa: E402
import search_stim as ss  # noqa: E402
from search_stim import io, search  # noqa: E402

MAX_LOSS = 0.05


def best_in_row(rows, sample):
    """Largest float S/N of the row holding a sample, as (snr, dm, sample, width_log2)."""
    snr, place = rows[sample // search.BLOCK]
    row = sample % search.BLOCK // search.ROW
    index = np.unravel_index(int(np.argmax(snr[:, row, :])), snr[:, row, :].shape)
    return (float(snr[index[0], row, index[1]]), int(index[0]), int(place[index[0], row, index[1]]),
            int(index[1]))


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
    for number, pulse in enumerate(pulses):
        trial = ss.pulse_trial(pulse, cfg)
        sample = ss.pulse_sample(pulse, cfg, start)
        block = sample // search.BLOCK
        if block >= blocks:
            verdict.check(False, f"pulse {number} lies in block {block}, past the searched blocks")
            continue
        snr_float, dm_float, t_float, w_float = best_in_row(rows_float, sample)
        verdict.info(f"pulse {number}: trial {trial:.2f}, t {sample}, block {block}, float model "
                     f"DM {dm_float} t {t_float} w {1 << w_float} S/N {snr_float:.2f}")
        inside = [item for item in found if item.sample // search.ROW == sample // search.ROW]
        if not inside:
            verdict.check(False, f"pulse {number}: no design candidate in the row of t {sample}")
            continue
        best = max(inside, key=lambda item: item.snr)
        width = 1 << max(best.width_log2, w_float)
        loss = 1.0 - best.snr / snr_float
        verdict.info(f"pulse {number}: design {ss.describe(best)}, S/N loss {100 * loss:.2f}%")
        nearest = int(search.round_half_up(trial))
        verdict.check(abs(best.dm - nearest) <= 1,
                      f"pulse {number}: DM {best.dm} within one trial of trial {nearest}, the "
                      f"nearest to {trial:.2f}")
        verdict.check(abs(best.sample - t_float) <= width,
                      f"pulse {number}: t {best.sample} within {width} of {t_float}")
        verdict.check(abs(best.width_log2 - w_float) <= 1,
                      f"pulse {number}: width {1 << best.width_log2} near {1 << w_float}")
        verdict.check(loss <= MAX_LOSS,
                      f"pulse {number}: S/N loss {100 * loss:.2f}% (limit {100 * MAX_LOSS:.0f}%)")

    # Nothing away from the pulses
    rows_with_pulse = {ss.pulse_sample(pulse, cfg, start) // search.ROW for pulse in pulses}
    stray = [item for item in found if item.sample // search.ROW not in rows_with_pulse]
    verdict.check(not stray, f"{len(stray)} candidates outside the rows of the pulses")
    verdict.check(regs.get(f"inst{gen.INDEX}_QUEUE_DROP_COUNT") == 0, "no queue drops")
    excised = ss.model_excised(model, start, cfg)
    value = regs.get(f"inst{gen.INDEX}_EXCISED_COUNT")
    verdict.check(value == excised, f"EXCISED_COUNT {value}, model {excised}")
    verdict.finish()


if __name__ == "__main__":
    main()
