"""Filter, FFT and requantizer arithmetic tests."""

import sys

import numpy as np
from common import Checks

from cor_model import channelizer, fft, prototype


def int8_noise(rng, count, rms):
    parts = np.clip(np.rint(rng.standard_normal((2, count)) * rms), -128, 127)
    return parts[0] + 1j * parts[1]


def reference_branch(coef18, samples, M, m, p, shift):
    # Evaluate y_p(m) term by term with Python integers
    D = 3 * M // 4
    results = []
    for part in (lambda value: int(value.real), lambda value: int(value.imag)):
        total = 0
        for k in range(12):
            n = k * M + p
            tap = int(coef18[n]) if n < 6 * M else int(coef18[12 * M - 1 - n])
            total += tap * part(samples[m * D + n])
        if shift:
            total = (total + (1 << (shift - 1))) >> shift
        results.append(max(-(1 << 17), min((1 << 17) - 1, total)))
    return complex(results[0], results[1])


def reference_requant(value, gain, req_shift):
    out = []
    clamped = False
    for part in (int(value.real), int(value.imag)):
        shift = 8 + req_shift
        rounded = (part * gain + (1 << (shift - 1))) >> shift
        clamped |= rounded > 127 or rounded < -128
        out.append(max(-128, min(127, rounded)))
    return complex(out[0], out[1]), clamped


def main():
    checks = Checks("arith")
    rng = np.random.default_rng(11)

    # Check the filter bit-exactly against a term-by-term sum
    for M, shift, rms in ((256, 6, 40.0), (768, 0, 3.0), (1536, 9, 127.0)):
        coef18, _ = prototype.design(M)
        if M == 1536:
            coef18 = rng.integers(-(1 << 17), 1 << 17, size=6 * M)
        config = channelizer.Channelizer(M, coef18, pfb_shift=shift)
        x = int8_noise(rng, 14 * M, rms)
        bad = []
        for m in (0, 1, 2):
            y, clamped = config.filter(x, m)
            for p in list(rng.integers(0, M, size=20)) + [0, M - 1, M // 2]:
                want = reference_branch(coef18, x, M, m, p, shift)
                if y[p] != want:
                    bad.append((m, p, y[p], want))
        checks.check(f"filter bit-exact at M={M} shift={shift}", not bad, f"{bad[:3]}")
        if M == 1536:
            checks.check("filter saturates and flags random taps at full scale", clamped.any())

    # Check the circular shift and FFT against the absolute-phase formula
    M = 256
    D = 3 * M // 4
    coef18, _ = prototype.design(M)
    taps = prototype.full_taps(coef18).astype(np.float64)
    config = channelizer.Channelizer(M, coef18, pfb_shift=8, fft_scale=0b11 << 6)
    x = int8_noise(rng, 20 * M, 30.0)
    y = int8_noise(rng, 20 * M, 30.0)
    frames = config.run(x, y)
    checks.check("frame count of a contiguous run", len(frames) == (20 * M - 12 * M) // D + 1)
    kernel = np.exp(-2j * np.pi * np.outer(np.arange(M), np.arange(M)) / M)
    worst = 0.0
    worst_phase = 0.0
    for frame in frames[:5]:
        m = frame.mode_index
        for pol, samples in enumerate((x, y)):
            branch, _ = config.filter(samples, m)
            v = np.array([branch[(n - (m * D) % M) % M] for n in range(M)])
            direct = kernel @ v * 2.0**-2
            worst = max(worst, np.max(np.abs(direct - frame.chan18_double[pol])))
            # Compare with the modulated-filter form
            times = m * D + np.arange(12 * M)
            modulated = samples[times] * taps
            phase = np.exp(-2j * np.pi * np.outer(np.arange(M), times) / M) @ modulated
            phase *= 2.0 ** (-8 - 2)
            error = np.abs(phase - frame.chan18_double[pol]) / np.sqrt(np.mean(np.abs(phase) ** 2))
            worst_phase = max(worst_phase, float(np.max(error)))
    checks.check("FFT equals the direct DFT times 2^-S", worst < 1e-6, f"{worst:.2e}")
    checks.check(
        "shifted frames equal the absolute-phase modulated filter",
        worst_phase < 0.05,
        f"largest relative error {worst_phase:.2e} (filter rounding only)",
    )

    # Check the stage scaling bookkeeping
    checks.check("S counts active radix-2 bits", fft.total_shift(256, 0x3FFF) == 8)
    checks.check("S ignores inactive stages", fft.total_shift(256, 0xF << 2) == 0)
    checks.check("S counts the radix-3 shift", fft.total_shift(768, 0b11 | 1 << 13) == 4)
    checks.check("radix-2 stages of 4,096", fft.active_r2_stages(4096) == list(range(12)))
    checks.check("radix-2 stages of 3,072", fft.active_r2_stages(3072) == list(range(2, 12)))

    # Check the DIF stage walk ends at the transform
    for M, scale in ((256, 0x155 << 2), (768, 0b10 | 0xAA << 6)):
        v = int8_noise(rng, M, 100.0)
        peaks = fft.stage_peaks(v, M, scale)
        final = np.max(np.abs(fft.fft_double(v, M, scale)))
        checks.check(
            f"last stage peak equals the FFT peak at M={M}",
            abs(peaks[-1][1] - final) < 1e-6 * final,
            f"{peaks[-1][1]:.3f} vs {final:.3f}",
        )

    # Predict FFT saturation of a full-scale tone and of small noise
    M = 1024
    coef18, _ = prototype.design(M)
    tone = np.exp(2j * np.pi * 100.5 / M * np.arange(14 * M)) * 127
    tone = np.rint(tone.real) + 1j * np.rint(tone.imag)
    loud = channelizer.Channelizer(M, coef18, pfb_shift=7, fft_scale=0)
    frame = loud.run(tone, tone)[0]
    checks.check("full-scale tone without scaling saturates", frame.flags["fft_sat"] is True)
    quiet = channelizer.Channelizer(M, coef18, pfb_shift=12, fft_scale=0x3FFF)
    noise = int8_noise(rng, 14 * M, 10.0)
    frame = quiet.run(noise, noise)[0]
    checks.check("small noise with full scaling does not saturate", frame.flags["fft_sat"] is False)

    # Check the requantizer bit-exactly on random 18-bit values
    M = 512
    gains = rng.integers(0, 1 << 16, size=M)
    chan18 = rng.integers(-(1 << 17), 1 << 17, size=(2, M)) + 1j * rng.integers(
        -(1 << 17), 1 << 17, size=(2, M)
    )
    chan18[:, :M // 2] = np.rint(chan18[:, :M // 2] / 4096)
    for req_shift in (0, 3, 15):
        chan8, sat, count = channelizer.requantize(chan18, gains, req_shift)
        bad = 0
        clamps = 0
        for pol in range(2):
            for channel in range(M):
                want, clamped = reference_requant(chan18[pol, channel], int(gains[channel]), req_shift)
                bad += chan8[pol, channel] != want
                clamps += clamped
        checks.check(
            f"requantizer bit-exact with REQ_SHIFT={req_shift}",
            bad == 0 and count == clamps and sat == (clamps > 0),
            f"{bad} mismatches, {count} clamps, reference {clamps}",
        )
    chan8, sat, count = channelizer.requantize(np.array([[127.4 * 256 + 0.0j]]), [1], 0)
    checks.check("rounding half up at the clamp edge", chan8[0, 0] == 127 + 0j and not sat)
    half = channelizer.requantize(np.array([[-384 + 384j]]), [1], 0)[0][0, 0]
    checks.check("ties round towards +infinity", half == -1 + 2j, f"{half}")
    return checks.finish()


if __name__ == "__main__":
    sys.exit(main())
