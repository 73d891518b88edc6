#!/usr/bin/env python3
"""Top-level CW overflow test: saturation flags and clamped values."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "tb"))

import cor_tb_io as io  # noqa: E402
import gen  # noqa: E402

FFT_SAT_IRQ = 1 << 2


def active_stage_mask(M):
    n = int(np.log2(M))
    return sum(1 << (1 + s) for s in range(12 - n, 12))


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    verdict = io.Verdict("top_cw_overflow")
    config, beats, channel = gen.stimulus(seed)
    result = io.model_stream(beats, config)
    expected = io.valid_frames(result.frames)
    verdict.check(all(frame.flags["fft_sat"] for frame in expected),
                  "the model saturates the FFT in every valid frame (stimulus sanity)")

    frames, _ = io.received_frames(outdir)
    verdict.check(len(frames) == len(result.frames),
                  f"{len(frames)} frames received, {len(result.frames)} expected")
    verdict.check([frame.tag for frame in frames] == [model.number & 0xFF for model in
                                                      result.frames[:len(frames)]],
                  "frame tags in order")
    for model in expected:
        if model.number >= len(frames):
            continue
        frame = frames[model.number]
        verdict.check(frame.flags["fft_sat"], f"frame {model.number}: fft_sat in tuser")
        verdict.check(frame.flags["req_sat"], f"frame {model.number}: req_sat in tuser")
        verdict.check(frame.beats == gen.M // 4, f"frame {model.number}: {frame.beats} beats")

        # The true tone bin is far beyond 18 bits, so a clamped result keeps its sign
        for pol in range(2):
            want = model.chan18_double[pol, channel]
            got = frame.chan8[pol, channel]
            for part, (w, g) in enumerate(((want.real, got.real), (want.imag, got.imag))):
                if abs(w) >= 1 << 17:
                    verdict.check(np.sign(g) == np.sign(w) and abs(g) >= 127,
                                  f"frame {model.number} pol {'XY'[pol]} "
                                  f"{'IQ'[part]}: {g:+.0f}, ideal {w:+.3g}, clamped not wrapped")

    # The same at the FFT output, where a wrapped value would change sign
    probe = io.read_fft(os.path.join(outdir, "fft.txt"), gen.M)
    for model in expected:
        rtl = probe.get(model.number)
        if rtl is None:
            verdict.check(False, f"frame {model.number} missing at the FFT output")
            continue
        limit = 1 << 17
        verdict.check(np.all(np.abs(rtl.real) <= limit) and np.all(np.abs(rtl.imag) <= limit),
                      f"frame {model.number}: 18-bit values in range")
        for pol in range(2):
            want = model.chan18_double[pol, channel]
            got = rtl[pol, channel]
            for part, (w, g) in enumerate(((want.real, got.real), (want.imag, got.imag))):
                if abs(w) >= limit:
                    verdict.check(np.sign(g) == np.sign(w) and abs(g) >= limit // 2,
                                  f"frame {model.number} pol {'XY'[pol]} {'IQ'[part]} at the "
                                  f"FFT: {g:+.0f}, ideal {w:+.3g}")

    regs = io.read_regs(outdir)
    flags = regs.get("FFT_SAT_FLAGS", 0)
    verdict.check(flags != 0, f"FFT_SAT_FLAGS {flags:#x} set")
    verdict.check(flags & ~active_stage_mask(gen.M) == 0,
                  f"FFT_SAT_FLAGS {flags:#x} only on active stages")
    verdict.check(regs.get("FFT_SAT_FLAGS_CLEARED") == 0,
                  f"FFT_SAT_FLAGS {regs.get('FFT_SAT_FLAGS_CLEARED')} after write-one-to-clear")
    verdict.check(regs.get("REQ_SAT_COUNT", 0) > 0, f"REQ_SAT_COUNT {regs.get('REQ_SAT_COUNT')}")
    floor = io.pfb_sat_floor(result)
    verdict.check(regs.get("PFB_SAT_COUNT", -1) >= floor,
                  f"PFB_SAT_COUNT {regs.get('PFB_SAT_COUNT')}, at least {floor} from valid frames")
    verdict.check(regs.get("IRQ_STATUS", 0) & FFT_SAT_IRQ != 0,
                  f"IRQ_STATUS {regs.get('IRQ_STATUS', 0):#x} has the FFT saturation bit")
    verdict.finish()


if __name__ == "__main__":
    main()
