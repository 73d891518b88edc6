#!/usr/bin/env python3
"""Top-level reconstruction test: 4/3 synthesis bank from the 8-bit output."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "tb"))

import cor_tb_io as io  # noqa: E402
import gen  # noqa: E402
from cor_model import prototype, synthesis  # noqa: E402

LIMIT_DB = 40.0
BAND = (-0.45, 0.45)


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    verdict = io.Verdict("top_reconstruct")
    config, _, x, y = gen.stimulus(seed)
    M = config.M
    taps = prototype.full_taps(config.coef18).astype(np.float64)

    # The first frames after the startup commit are invalid, mode frame 0 follows them
    frames, _ = io.received_frames(outdir)
    complete = [frame for frame in frames if frame.beats == M // 4]
    total = io.STARTUP_INVALID + gen.FRAMES
    verdict.check(len(complete) >= total, f"{len(complete)} whole frames of {total}")
    tags = [frame.tag for frame in complete[:total]]
    verdict.check(tags == [number & 0xFF for number in range(len(tags))],
                  f"frame tags run from 0 without a gap ({len(tags)} frames)")
    invalid = [frame.flags["invalid"] for frame in complete[:io.STARTUP_INVALID]]
    verdict.check(all(invalid), f"the first {io.STARTUP_INVALID} frames are invalid")
    used = complete[io.STARTUP_INVALID:total]
    verdict.check(not any(frame.flags["invalid"] for frame in used), "later frames are valid")
    if len(used) < 2:
        verdict.finish()

    stack = np.stack([frame.chan8 for frame in used])
    for pol, samples in enumerate((x, y)):
        xhat, start, stop = synthesis.reconstruct(stack[:, pol, :], M, taps, 0, config.gains)
        snr = synthesis.snr_db(samples[start:stop], xhat, band=BAND)
        verdict.check(snr >= LIMIT_DB,
                      f"M = {M} pol {'XY'[pol]}: {snr:.1f} dB in band (limit {LIMIT_DB} dB)")
    verdict.finish()


if __name__ == "__main__":
    main()
