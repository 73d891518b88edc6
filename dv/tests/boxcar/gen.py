#!/usr/bin/env python3
"""Write drain beats with injected pulses for the boxcar test."""

import json
import sys
from pathlib import Path

import numpy as np


def main():
    outdir = Path(sys.argv[1])
    seed = int(sys.argv[2])
    rng = np.random.default_rng(500 + seed)
    outdir.mkdir(parents=True, exist_ok=True)

    # Fourteen DMs put the record of DM 12 across a 4 KB page
    ndm = 14 if seed % 4 == 3 else int(rng.integers(3, 6))
    blocks = 8
    insts = [0, 2] if seed % 2 and ndm < 10 else [1]
    cfg = {"shift": int(rng.integers(0, 4)), "thresh": int(rng.integers(5, 8)) * 256, "warmup": 2,
           "ndm": ndm, "blocks": blocks, "insts": insts}
    sigma = float(rng.uniform(20, 200)) * (1 << cfg["shift"])
    offset = float(rng.uniform(-500, 500))
    print(f"gen: boxcar seed {seed}, {len(insts)} instances, {ndm} DMs, {blocks} blocks, shift {cfg['shift']}")

    series = {}
    pulses = []
    for inst in insts:
        for dm in range(ndm):
            data = rng.normal(offset, sigma, size=blocks * 256)
            series[(inst, dm)] = data
        for block in range(cfg["warmup"], blocks):
            if rng.random() < 0.7:
                width = int(rng.integers(0, 8))
                w = 1 << width
                start = block * 256 + int(rng.integers(0, 256 - 1))
                snr = float(rng.uniform(12, 30))
                dm0 = int(rng.integers(0, ndm))
                for dm in range(ndm):
                    fall = max(0.0, 1.0 - 0.4 * abs(dm - dm0))
                    amplitude = snr * sigma / np.sqrt(w) * fall
                    end = min(start + w, blocks * 256)
                    series[(inst, dm)][start:end] += amplitude
                pulses.append((inst, dm0, start, width, snr))

    beats = []
    for block in range(blocks):
        for inst in insts:
            for dm in range(ndm):
                values = np.clip(np.round(series[(inst, dm)][block * 256:(block + 1) * 256]), -(1 << 19), (1 << 19) - 1)
                for row in range(4):
                    for part in range(4):
                        chunk = values[64 * row + 16 * part:64 * row + 16 * part + 16].astype(int)
                        last_dm = int(row == 3 and part == 3)
                        last_block = int(last_dm and dm == ndm - 1)
                        beats.append([inst, block, dm, row, part, last_dm, last_block] + list(chunk))

    with open(outdir / "boxcar_drain.txt", "w") as handle:
        for beat in beats:
            handle.write(" ".join(str(int(value)) for value in beat) + "\n")
    with open(outdir / "boxcar_cfg.txt", "w") as handle:
        handle.write(f"{cfg['shift']} {cfg['thresh']} {cfg['warmup']} {len(beats)} {ndm}\n")
    (outdir / "boxcar_cfg.json").write_text(json.dumps(cfg))
    (outdir / "boxcar_pulses.json").write_text(json.dumps(pulses))
    print(f"gen: {len(beats)} drain beats, {len(pulses)} pulses")


if __name__ == "__main__":
    main()
