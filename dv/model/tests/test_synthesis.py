"""Prototype, synthesis bank and metric tests."""

import sys
import time

import numpy as np
from common import Checks

from cor_model import channelizer, metrics, prototype, synthesis

TARGET_DB = 40.0
BANK_MARGIN_DB = 55.0


def band_noise(rng, count, band, rms):
    # Shape white noise to a band in cycles per sample and round to int8
    spectrum = rng.standard_normal(count) + 1j * rng.standard_normal(count)
    freqs = np.fft.fftfreq(count)
    spectrum[(freqs < band[0]) | (freqs >= band[1])] = 0.0
    x = np.fft.ifft(spectrum)
    x *= rms / np.sqrt(np.mean(np.abs(x) ** 2) / 2.0)
    return np.clip(np.rint(x.real), -128, 127) + 1j * np.clip(np.rint(x.imag), -128, 127)


def main():
    checks = Checks("synthesis")
    rng = np.random.default_rng(21)

    for M in (768, 4096):
        started = time.time()
        coef18, design = prototype.design(M)
        taps = prototype.full_taps(coef18)
        checks.check(f"M={M} prototype has 6M stored taps", coef18.shape == (6 * M,))
        checks.check(
            f"M={M} prototype is symmetric and 18-bit",
            np.array_equal(taps, taps[::-1]) and taps.max() == (1 << 17) - 1 and taps.min() >= -(1 << 17),
        )
        error = prototype.nyquist_error(taps.astype(np.float64), M)
        checks.check(f"M={M} |H|^2 is near Nyquist(M)", error < 1e-3, f"{error:.2e}")

        # Rebuild the input from the double-precision analysis
        D = 3 * M // 4
        count = (80 if M == 768 else 40) * M
        x = rng.standard_normal(count) + 1j * rng.standard_normal(count)
        frames = synthesis.analyze(x, M, taps)
        xhat, start, stop = synthesis.reconstruct(frames, M, taps)
        snr = synthesis.snr_db(x[start:stop], xhat)
        checks.check(f"M={M} bank alone rebuilds above {BANK_MARGIN_DB} dB", snr > BANK_MARGIN_DB, f"{snr:.1f} dB")
        if M == 768:
            xhat, start, stop = synthesis.reconstruct(frames, M, taps, iterations=1)
            snr = synthesis.snr_db(x[start:stop], xhat)
            checks.check("one refinement pass passes 100 dB", snr > 100.0, f"{snr:.1f} dB")

            # Break the reconstruction with a flipped circular shift
            flipped = np.array(
                [np.fft.fft(np.roll(np.fft.ifft(frame), -2 * ((m * D) % M))) for m, frame in enumerate(frames)]
            )
            xhat, start, stop = synthesis.reconstruct(flipped, M, taps)
            snr = synthesis.snr_db(x[start:stop], xhat)
            checks.check("a flipped circular shift fails the reconstruction", snr < 10.0, f"{snr:.1f} dB")
            shifted, start, stop = synthesis.reconstruct(frames, M, taps)
            snr = synthesis.snr_db(x[start + 1:stop], shifted[:-1])
            checks.check("a one-sample misalignment fails", snr < 20.0, f"{snr:.1f} dB")

        # Rebuild band-limited noise from the fixed-point 8-bit output
        band = (-0.12, 0.18)
        xs = band_noise(rng, 40 * M, band, 40.0)
        ys = band_noise(rng, 40 * M, band, 40.0)
        probe = channelizer.Channelizer(M, coef18, pfb_shift=9, fft_scale=0x3FFF & ~(0xF << 2))
        sample = np.concatenate([probe.frame(xs, ys, m).chan18_double for m in range(3)], axis=1)
        strong = sample[np.abs(sample) > 0.1 * np.abs(sample).max()]
        gain = channelizer.level_gain(strong, 36.0, req_shift=0)
        config = channelizer.Channelizer(
            M, coef18, np.full(M, gain), pfb_shift=9, fft_scale=0x3FFF & ~(0xF << 2)
        )
        result = config.run(xs, ys)
        saturated = sum(frame.counts["pfb_sat"] for frame in result)
        checks.check(f"M={M} test levels leave the filter unsaturated", saturated == 0)
        for pol, samples in enumerate((xs, ys)):
            chan8 = np.array([frame.chan8[pol] for frame in result])
            xhat, start, stop = synthesis.reconstruct(chan8, M, taps)
            snr = synthesis.snr_db(samples[start:stop], xhat, band=band)
            checks.check(
                f"M={M} pol {'XY'[pol]} 8-bit output rebuilds at {TARGET_DB} dB in band",
                snr >= TARGET_DB,
                f"{snr:.1f} dB",
            )
        print(f"[synthesis] M={M} took {time.time() - started:.1f} s", flush=True)

    # Check the dBc metric
    ref = np.exp(2j * np.pi * 0.1 * np.arange(1024)) * 1000.0
    checks.check("exact match is -inf dBc", metrics.dbc(ref, ref) == -np.inf)
    noisy = ref + 1.0
    value = metrics.dbc(noisy, ref)
    checks.check("error of 1 on 1,000 is -60 dBc", abs(value + 60.0) < 1e-9, f"{value:.3f}")
    channels = np.array([1000.0, 10.0, 10.0, 10.0])
    value = metrics.dbc_peak(channels + 1.0, channels)
    want = 10.0 * np.log10(4.0 / 1e6)
    checks.check("peak dBc uses the strongest channel", abs(value - want) < 1e-9, f"{value:.2f}")
    return checks.finish()


if __name__ == "__main__":
    sys.exit(main())
