#!/usr/bin/env python3
"""Check boxcar peaks, markers and records against the integer model."""

import json
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import boxcar_model as model  # noqa: E402

SNR_LOSS = 0.05


def main():
    outdir = Path(sys.argv[1])
    cfg = json.loads((outdir / "boxcar_cfg.json").read_text())
    rows = [[int(word) for word in line.split()] for line in (outdir / "boxcar_drain.txt").read_text().splitlines()]
    got = [tuple(int(word) for word in line.split())
           for line in (outdir / "boxcar_events.txt").read_text().splitlines() if line.strip()]

    # Group the drain beats by block, instance and DM
    series = {}
    for row in rows:
        inst, block, dm, r, part = row[:5]
        series.setdefault((block, inst, dm), np.zeros(256, dtype=np.int64))
        series[(block, inst, dm)][64 * r + 16 * part:64 * r + 16 * part + 16] = row[7:]

    records = {}
    warm = {}
    want = []
    floats = []
    ndm = cfg["ndm"]
    for block in range(cfg["blocks"]):
        for inst in cfg["insts"]:
            fresh = block == 0
            peak_ok = warm.get(inst, 0) >= cfg["warmup"]
            for dm in range(ndm):
                record = records.setdefault((inst, dm), model.Record())
                events, snrs = model.search_dm(record, series[(block, inst, dm)], block, dm, inst, cfg,
                                               peak_ok, fresh)
                want.extend(events)
                floats.extend(snrs)
            want.append((model.BLOCK_END, inst, block, ndm - 1, 0, 0, 0))
            warm[inst] = min(warm.get(inst, 0) + 1, 15)

    failures = 0
    peaks = [event for event in want if event[0] == model.PEAK]
    print(f"check: model {len(want)} events, {len(peaks)} peaks; design {len(got)} events")
    if got != want:
        failures += 1
        print("check: FAIL event streams differ")
        for index, (left, right) in enumerate(zip(got, want)):
            if left != right:
                print(f"check:   first difference at {index}: design {left} model {right}")
                break
    if not peaks:
        failures += 1
        print("check: FAIL no peaks, the test checks nothing")
    early = [event for event in got if event[0] == model.PEAK and event[2] < cfg["warmup"]]
    if early:
        failures += 1
        print(f"check: FAIL {len(early)} peaks during warm-up")

    # S/N against floating point
    worst = 1.0
    for event, fsnr in zip(peaks, floats):
        ratio = (event[6] / 256.0) / fsnr if np.isfinite(fsnr) and event[6] < 0xFFFF else 1.0
        worst = min(worst, ratio)
    print(f"check: lowest integer to float S/N ratio {worst:.4f}")
    if worst < 1.0 - SNR_LOSS:
        failures += 1
        print(f"check: FAIL S/N more than {SNR_LOSS:.0%} below floating point")

    # Injected pulses are found
    pulses = json.loads((outdir / "boxcar_pulses.json").read_text())
    missed = 0
    for inst, dm0, start, width, snr in pulses:
        near = [event for event in got if event[0] == model.PEAK and event[1] == inst and abs(event[3] - dm0) <= 1
                and start - 128 <= event[4] <= start + (1 << width) + 128]
        if not near:
            missed += 1
    print(f"check: {len(pulses) - missed} of {len(pulses)} injected pulses found")
    if missed:
        failures += 1
        print("check: FAIL injected pulses missed")

    # Final record contents
    stored = {}
    for line in (outdir / "boxcar_records.txt").read_text().splitlines():
        inst, dm, beat, value = line.split()
        stored[(int(inst), int(dm), int(beat))] = int(value, 16)
    bad = 0
    for (inst, dm), record in records.items():
        for beat, value in enumerate(model.record_beats(record)):
            if stored.get((inst, dm, beat)) != value:
                bad += 1
    print(f"check: {len(records)} records compared, {bad} beats differ")
    if bad:
        failures += 1
        print("check: FAIL record contents")

    if failures:
        print(f"check: {failures} failures")
        sys.exit(1)
    print("check: boxcar passed")


if __name__ == "__main__":
    try:
        main()
    except FileNotFoundError as missing:
        print(f"check: FAIL missing output {missing.filename}")
        sys.exit(1)
