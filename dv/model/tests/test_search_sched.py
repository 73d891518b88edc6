"""Admission and engine scheduler model tests."""

import sys
import time
from fractions import Fraction

import numpy as np
from common import Checks

from cor_model import search, search_sched

M = 4096
SIZES = (256, 512, 768, 1024, 1536, 2048, 3072, 4096)


def random_config(rng):
    while True:
        nf = int(rng.choice([1, 2, 4, 8, 16]))
        cfg = search.SearchConfig(
            ndm=int(rng.choice([1, 2, 3, 14, 33, 64, 65, 100, 128, 192, 500, 2048])),
            dm0=int(rng.integers(0, 1 << 20)) if rng.random() < 0.3 else int(rng.integers(0, 4096)),
            dm_step=int(rng.integers(0, 2049)),
            nf=nf,
            nt=int(rng.choice([1, 2, 4, 8, 16, 32, 64, 128, 256])),
            nsk=int(rng.choice(search.SK_WINDOWS)),
        )
        if search.bottom_delay(cfg, cfg.ndm - 1) < search.MAX_DELAY << search.DELAY_FRAC_BITS:
            return cfg


def test_admission(checks, rng):
    checks.check("load limit is 90% of the engine", search.LOAD_LIMIT == int(14.4 * (1 << 20))
                 and search.LOAD_LIMIT == 15099494)
    table = [
        (search.SearchConfig(ndm=65, dm0=0, dm_step=256, nf=1, nt=16), 64, 21, 8320, 250, 4275840),
        (search.SearchConfig(ndm=14, dm0=0, dm_step=2048, nf=1, nt=1), 104, 24, 1792, 152, 14835712),
        (search.SearchConfig(ndm=1, dm0=1048320, dm_step=0, nf=1, nt=1), 4095, 273, 2457, 64, 20193280),
        (search.SearchConfig(ndm=1, dm0=1048320, dm_step=0, nf=1, nt=2), 4095, 273, 2457, 64, 10096640),
    ]
    for cfg, d_max, tiles, work, overlap, load in table:
        got = (search.delay_max(cfg), search.tiles_per_window(cfg), search.block_work(cfg),
               sum(search.job_overlap(cfg, size) for size in search.job_sizes(cfg.ndm)), search.load(cfg))
        checks.check(f"load table row N_DM {cfg.ndm} N_t {cfg.nt}", got == (d_max, tiles, work, overlap, load),
                     f"{got}")
    checks.check("the fetch-bound one-trial instance is refused alone",
                 search.commit_reason(table[2][0], M) == search.COMMIT_LOAD
                 and search.commit_reason(table[3][0], M) == search.COMMIT_OK)

    # Compare with compute-only load and block period
    agree = True
    bound = True
    share = True
    tried = 0
    compute = 0
    for _ in range(3000):
        cfg = random_config(rng)
        load = search.load(cfg)
        tiles = search.tiles_per_window(cfg)
        overlap = sum(search.job_overlap(cfg, size) for size in search.job_sizes(cfg.ndm))
        if all(128 * size >= 9 * tiles for size in search.job_sizes(cfg.ndm)):
            compute += 1
            agree &= load == -(-(1 << 10) * ((1 << 10) * cfg.ndm + cfg.nf * overlap) // (cfg.nf * cfg.nt))
        else:
            bound &= load >= search.compute_load(cfg)
        for size in SIZES:
            if size % cfg.nf or (size // cfg.nf) % 16:
                continue
            channels = size // cfg.nf
            engine_clocks = Fraction(search.block_work(cfg) * channels, 32) + Fraction(overlap * size, 256)
            period = 64 * cfg.nt * size
            exact = engine_clocks / period * (1 << 24)
            share &= load == -(-exact.numerator // exact.denominator)
            tried += 1
    checks.check("compute-bound loads equal ceil(2^10 (2^10 N_DM + N_f E) / (N_f N_t))", agree and compute > 100,
                 f"{compute} compute-bound configurations")
    checks.check("fetch-bound loads exceed the compute formula", bound)
    checks.check("load is the charged share of a block period at every M", share and tried > 1000,
                 f"{tried} cases")

    # Run commit checks in order
    good = search.SearchConfig(ndm=64, dm0=0, dm_step=256, nf=4, nt=8)
    cases = [
        ("N_DM 0", search.SearchConfig(ndm=0), search.COMMIT_RANGE),
        ("N_sk 2,048", search.SearchConfig(nsk=2048), search.COMMIT_RANGE),
        ("delay 4,096", search.SearchConfig(ndm=2, dm0=4095 << 8, dm_step=256), search.COMMIT_DELAY),
        ("step above 8", search.SearchConfig(ndm=2, dm_step=2049), search.COMMIT_STEP),
        ("N_f 3", search.SearchConfig(nf=3), search.COMMIT_NF),
        ("good", good, search.COMMIT_OK),
    ]
    for label, cfg, code in cases:
        checks.check(f"commit check {label}", search.commit_reason(cfg, M) == code)
    checks.check("commit check window size",
                 search.commit_reason(good, M, window_size=1024 * 16384 + 64 * 320 - 1) == search.COMMIT_WINDOW_SIZE
                 and search.commit_reason(good, M, window_size=1024 * 16384 + 64 * 320) == search.COMMIT_OK)
    room = search.LOAD_LIMIT - search.load(good)
    checks.check("commit check load sum", search.commit_reason(good, M, other_loads=[room]) == search.COMMIT_OK
                 and search.commit_reason(good, M, other_loads=[room + 1]) == search.COMMIT_LOAD)


def test_grant(checks):
    cases = [
        ("round-robin after the last grant", 1, [True] * 4, [0, 5, 5, 5], 2),
        ("wraps past the last instance", 3, [True, True, False, False], [0, 0, 0, 0], 0),
        ("skips a negative credit", 0, [True, True, True, True], [9, -1, 3, 0], 2),
        ("skips an instance with no ready job", 0, [True, False, True, True], [0, 9, -2, 4], 3),
        ("falls back to the highest credit", 0, [True, True, True, False], [-9, -5, -7, 6], 1),
        ("tie goes first in round-robin order", 1, [True, True, True, True], [-3, -3, -4, -3], 3),
        ("the last granted takes its next job when alone", 2, [False, False, True, False], [0, 0, -8, 0], 2),
        ("nothing ready", 0, [False] * 4, [0] * 4, None),
    ]
    for label, last, ready, credit, expect in cases:
        got = search_sched.grant(last, ready, credit)
        checks.check(f"grant: {label}", got == expect, f"got {got}")


def test_credit(checks):
    unit = search_sched.CREDIT_UNIT
    limit = search_sched.CREDIT_LIMIT
    cases = [
        ("a waiting instance saves no credit", 5 * unit, 100, 10 ** 6, 0, 0),
        ("a waiting debt is repaid up to zero", -50 * unit, 1, 10, 0, -50 * unit + 10),
        ("a ready instance earns its load", -10, 7, 0, 100, 690),
        ("waiting then ready earns from zero", 3 * unit, 2, 50, 20, 40),
        ("credit is capped at the largest job", limit - 5, 3, 0, 100, limit),
    ]
    for label, credit, load, waiting, ready, expect in cases:
        got = search_sched.accrue(credit, load, waiting, ready)
        checks.check(f"credit: {label}", got == expect, f"got {got}")


def run_mix(checks, label, configs, starts, clocks):
    started = time.time()
    streams = [search_sched.Stream(cfg, start) for cfg, start in zip(configs, starts)]
    result = search_sched.simulate(streams, M, clocks)
    loads = sum(search.load(cfg) for cfg in configs)
    waits = [result.worst_wait(index) for index in range(len(configs))]
    slack = min(record.slack_blocks for record in result.blocks)
    counts = [sum(1 for record in result.blocks if record.inst == index) for index in range(len(configs))]
    checks.check(
        f"{label}: no overrun and bounded wait",
        not result.overruns and not result.wait_violations and min(counts) >= 2,
        f"load {loads / (1 << 24):.3f}, worst wait {max(waits):.1f} of {slack:.1f} blocks of slack, "
        f"blocks {counts}, busy {result.busy_clocks / clocks:.3f}, {time.time() - started:.1f} s"
        + (f", overruns {result.overruns[:3]}" if result.overruns else "")
        + (f", wait violations {result.wait_violations[:3]}" if result.wait_violations else ""),
    )
    return result


def test_scheduler(checks, rng):
    for label, configs in search_sched.review_mixes().items():
        checks.check(f"{label}: admitted", search_sched.admitted(configs))
        longest = max(64 * cfg.nt * M for cfg in configs)
        run_mix(checks, label, configs, [0] * len(configs), 40 * longest)
        staggered = [int(rng.integers(0, 64 * cfg.nt * M)) for cfg in configs]
        run_mix(checks, f"{label}, staggered starts", configs, staggered, 40 * longest)

    # Run random admitted mixes
    mixes = 0
    while mixes < 16:
        configs = [random_config(rng) for _ in range(4)]
        configs = [cfg for cfg in configs if cfg.nt <= 32 and M % cfg.nf == 0]
        if not configs or not search_sched.admitted(configs):
            continue
        if sum(search.load(cfg) for cfg in configs) < search.LOAD_LIMIT * 0.7:
            continue
        mixes += 1
        starts = [int(rng.integers(0, 64 * cfg.nt * M)) for cfg in configs]
        longest = max(64 * cfg.nt * M for cfg in configs)
        run_mix(checks, f"random mix {mixes}", configs, starts, 30 * longest)

    # Overload the engine
    heavy = search.SearchConfig(ndm=20, nf=1, nt=1, dm_step=256)
    streams = [search_sched.Stream(heavy, 0)]
    result = search_sched.simulate(streams, M, 400 * 64 * M)
    checks.check("an overloaded engine is caught overrunning", search.load(heavy) > 1 << 24 and bool(result.overruns),
                 f"load {search.load(heavy) / (1 << 24):.2f}, first overrun {result.overruns[:1]}")


def main():
    checks = Checks("search_sched")
    rng = np.random.default_rng(33)
    print("[search_sched] admission", flush=True)
    test_admission(checks, rng)
    print("[search_sched] credit rule", flush=True)
    test_credit(checks)
    print("[search_sched] grant rule", flush=True)
    test_grant(checks)
    print("[search_sched] scheduler", flush=True)
    test_scheduler(checks, rng)
    return checks.finish()


if __name__ == "__main__":
    sys.exit(main())
