#!/usr/bin/env python3
"""Top-level channel accuracy test: 18-bit dBc and 8-bit output against the model."""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "tb"))

import cor_tb_io as io  # noqa: E402
import gen  # noqa: E402
from cor_model import checker, metrics  # noqa: E402

LIMIT_DBC = -60.0


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    verdict = io.Verdict("top_chan_accuracy")
    config, beats = gen.stimulus(seed)
    result = io.model_stream(beats, config)
    expected = io.valid_frames(result.frames)
    verdict.info(f"M = {config.M}, {len(expected)} valid model frames")

    # 18-bit channel values
    probe = io.read_fft(os.path.join(outdir, "fft.txt"), config.M)
    for frame in expected:
        rtl = probe.get(frame.number)
        if rtl is None:
            verdict.check(False, f"frame {frame.number} missing at the FFT output")
            continue
        value = metrics.dbc(rtl, frame.chan18_double)
        verdict.check(value <= LIMIT_DBC,
                      f"M = {config.M} frame {frame.number}: {value:.1f} dBc (limit {LIMIT_DBC})")

    # 8-bit output within one LSB
    frames, _ = io.received_frames(outdir)
    report = checker.check_frame_sequence(frames, result.frames, tolerance=1, allow_drops=False,
                                          max_tail=0)
    verdict.extend(report.errors)
    verdict.check(not report.errors,
                  f"{len(report.matched)} output frames, {len(expected)} valid ones within 1 LSB")
    regs = io.read_regs(outdir)
    verdict.check(regs.get("FFT_SAT_FLAGS") == 0, f"FFT_SAT_FLAGS {regs.get('FFT_SAT_FLAGS')}")
    verdict.finish()


if __name__ == "__main__":
    main()
