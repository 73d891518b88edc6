#!/usr/bin/env python3
"""Warm-up test: the first searched block's pulses against the floating-point model."""

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import gen  # noqa: E402
import search_stim as ss  # noqa: E402
from search_stim import io, search  # noqa: E402

MAX_LOSS = 0.05
MAX_GAIN = 0.01

# A pulse injected at S/N 10 reads 10 less the search's losses, at most 30% with the grid step
# at the pulse width, within three standard deviations of the noise
LOW_SNR = gen.SNR * 0.7 - 3.0
HIGH_SNR = gen.SNR + 3.0


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    verdict = io.Verdict("top_search_warmup")
    inst, config, table, pulses, frames, gains = gen.stimulus(seed)
    cfg = inst.cfg
    regs = io.read_regs(outdir)
    start = regs.get(f"inst{gen.INDEX}_START_FRAME")
    verdict.check(start is not None, f"START_FRAME read ({start})")
    if start is None:
        verdict.finish()
    blocks = ss.expected_blocks(frames, cfg, start)
    verdict.check(regs.get(f"inst{gen.INDEX}_BLOCK_COUNT") == blocks,
                  f"BLOCK_COUNT {regs.get(f'inst{gen.INDEX}_BLOCK_COUNT')}, expected {blocks}")
    verdict.check(blocks == gen.WARMUP + 1, f"{blocks} blocks, the warm-up and one searched block")

    # Model runs, floating point and integer, with the statistics seeded by the last warm-up block
    model, _ = ss.model_frames(seed, config, table, pulses, frames, gains)
    _, rows_float, _, _ = ss.model_search(model, start, cfg, table, integer=False, blocks=blocks)
    _, _, result_int, _ = ss.model_search(model, start, cfg, table, integer=True, blocks=blocks)
    found, _ = ss.parse_candidates(regs, gen.INDEX, search.QUEUE_DEPTH)
    found = [item for item in found if any(item.words)]
    for item in found:
        verdict.info(f"design candidate {ss.describe(item)}")

    # Each pulse in the first searched block
    for number, pulse in enumerate(pulses):
        trial = ss.pulse_trial(pulse, cfg)
        chosen = ss.pulse_rows(pulse, cfg, start)
        verdict.check(chosen.start // search.ROWS == gen.WARMUP and chosen[-1] // search.ROWS == gen.WARMUP,
                      f"pulse {number} lies in rows {chosen.start} to {chosen.stop - 1}, inside block "
                      f"{gen.WARMUP}")
        snr_float, dm_float, t_float, w_float = ss.float_best(rows_float, chosen)
        verdict.check(LOW_SNR <= snr_float <= HIGH_SNR,
                      f"pulse {number}: trial {trial:.2f}, float model DM {dm_float} t {t_float} "
                      f"w {1 << w_float} S/N {snr_float:.2f}, within {LOW_SNR:.0f} to {HIGH_SNR:.0f}")
        inside = [item for item in found if item.sample // search.ROW in chosen
                  and abs(item.dm - trial) <= cfg.dm_tol]
        if not inside:
            verdict.check(False, f"pulse {number}: no design candidate in rows {chosen.start} to "
                          f"{chosen.stop - 1} within {cfg.dm_tol} trials of {trial:.2f}")
            continue
        best = max(inside, key=lambda item: item.snr)
        difference = best.snr / snr_float - 1.0
        verdict.check(-MAX_LOSS <= difference <= MAX_GAIN,
                      f"pulse {number}: design {ss.describe(best)}, S/N {100 * difference:+.2f}% against the "
                      f"float model's {snr_float:.2f} (limits -{100 * MAX_LOSS:.0f}% and +{100 * MAX_GAIN:.0f}%)")
        verdict.info(f"pulse {number}: DM {best.dm} is {abs(best.dm - trial):.2f} trials from {trial:.2f}")

    ss.match_sets(verdict, "candidates", found, result_int.queued, cfg.snr_thresh / (1 << search.SNR_FRAC_BITS))
    verdict.finish()


if __name__ == "__main__":
    main()
