"""Dispersed pulse recovery by the search model."""

import sys
import time

import numpy as np
from common import Checks

from cor_model import search, search_pulse

TARGET_SNR = 10.0
MAX_LOSS = 0.05

# Put the pulse late enough that the boxcar statistics have left the first
# block behind. That block holds the normalizer's 2^k blank samples, so its
# variance is low and it raises S/N by a factor that decays as (7/8)^blocks.
LATE_BLOCK = 24


def check_recovery(checks, label, pulse, found_float, found_int):
    end = pulse.sample + pulse.width - 1
    width_log2 = int(np.log2(pulse.width))
    detail = (f"true DM {pulse.dm} t {end} w {pulse.width}, float DM {found_float.dm} t {found_float.sample} "
              f"w {1 << found_float.width_log2} S/N {found_float.snr:.2f}, integer DM {found_int.dm} "
              f"t {found_int.sample} w {1 << found_int.width_log2} S/N {found_int.snr:.2f}")
    print(f"[search_pulse] {label}: {detail}", flush=True)
    for name, found in (("float", found_float), ("integer", found_int)):
        checks.check(f"{label}: {name} DM within one trial", abs(found.dm - pulse.dm) <= 1)
        checks.check(f"{label}: {name} time and width", abs(found.sample - end) <= pulse.width
                     and abs(found.width_log2 - width_log2) <= 1)
    checks.check(f"{label}: float S/N near {TARGET_SNR}", 0.7 * TARGET_SNR <= found_float.snr <= 1.3 * TARGET_SNR)
    checks.check(f"{label}: integer S/N loss at most 5%", found_int.snr >= (1 - MAX_LOSS) * found_float.snr,
                 f"{100 * (1 - found_int.snr / found_float.snr):.2f}% loss")


def test_fft_level(checks):
    M = 256
    table = search.unit_table(M)
    cases = [
        (1, search.SearchConfig(ndm=32, dm0=0, dm_step=512, norm_log2=6, warmup=3), 12.0, 4),
        (2, search.SearchConfig(ndm=32, dm0=0, dm_step=512, norm_log2=6, warmup=3), 17.4, 4),
        (3, search.SearchConfig(ndm=40, dm0=2000, dm_step=2048, norm_log2=7, warmup=3, box_shift=1), 25.5, 8),
        (4, search.SearchConfig(ndm=24, dm0=0, dm_step=768, nf=4, nt=2, norm_log2=6, warmup=3), 9.0, 2),
    ]
    for seed, cfg, dm, width in cases:
        started = time.time()
        rng = np.random.default_rng(seed)
        pulse = search_pulse.Pulse(dm=dm, sample=256 * 6 + int(rng.integers(0, 200)), width=width, snr=TARGET_SNR)
        count = 256 * 8 + search.delay_max(cfg) + 1
        chan = search_pulse.pulse_fft_values(cfg, M, table, pulse, count, rng)
        invalid = np.zeros(chan.shape[0], dtype=bool)
        _, found_float = search_pulse.search_fft_values(chan, invalid, cfg, table, integer=False)
        _, found_int = search_pulse.search_fft_values(chan, invalid, cfg, table, integer=True)
        check_recovery(checks, f"channel values seed {seed}", pulse, found_float, found_int)
        print(f"[search_pulse] seed {seed} took {time.time() - started:.1f} s", flush=True)


def test_detector_level(checks):
    M = 1024
    table = search.unit_table(M, f_top=1.0, f_bottom=0.6)
    cfg = search.SearchConfig(ndm=70, dm0=0, dm_step=2048, nf=4, nt=1, norm_log2=8, warmup=4)
    for seed in (5, 6):
        rng = np.random.default_rng(seed)
        pulse = search_pulse.Pulse(dm=float(rng.uniform(5, 65)), sample=256 * LATE_BLOCK + int(rng.integers(0, 200)),
                                   width=4, snr=TARGET_SNR)
        count = 256 * (LATE_BLOCK + 2) + search.delay_max(cfg) + 1
        power = search_pulse.pulse_power(cfg, M, table, pulse, count, rng)
        excise = np.zeros(count, dtype=bool)
        excise[300:310] = True
        _, found_float = search_pulse.run_search(power, excise, cfg, table, integer=False)
        _, found_int = search_pulse.run_search(np.floor(power), excise, cfg, table, integer=True)
        check_recovery(checks, f"detector output seed {seed}", pulse, found_float, found_int)

    # Search noise alone
    rng = np.random.default_rng(7)
    pulse = search_pulse.Pulse(dm=0.0, sample=0, width=1, snr=0.0)
    count = 256 * 9 + search.delay_max(cfg) + 1
    power = search_pulse.pulse_power(cfg, M, table, pulse, count, rng)
    _, found = search_pulse.run_search(power, np.zeros(count, dtype=bool), cfg, table, integer=False)
    checks.check("noise alone gives no S/N near the pulse", found.snr < 0.7 * TARGET_SNR, f"S/N {found.snr:.2f}")


def test_excision(checks):
    M = 256
    cfg = search.SearchConfig(ndm=8, nf=2, nt=4)
    rng = np.random.default_rng(8)
    chan = rng.normal(0, 1000, (40, 2, M)) + 1j * rng.normal(0, 1000, (40, 2, M))
    invalid = np.zeros(40, dtype=bool)
    invalid[[9, 22, 23]] = True
    samples, excise = search.integrate(search.stokes_i_int(np.rint(chan)), invalid, cfg.nf, cfg.nt)
    checks.check("samples holding a flagged frame are excised", excise.tolist() == [
        False, False, True, False, False, True, False, False, False, False])
    out, _ = search.normalize(samples, excise, 2)
    checks.check("excised samples reach the ring as 0", not out[excise].any() and out[~excise][2:].any())


def main():
    checks = Checks("search_pulse")
    print("[search_pulse] channel values", flush=True)
    test_fft_level(checks)
    print("[search_pulse] detector output", flush=True)
    test_detector_level(checks)
    print("[search_pulse] excision", flush=True)
    test_excision(checks)
    return checks.finish()


if __name__ == "__main__":
    sys.exit(main())
