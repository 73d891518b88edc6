#!/usr/bin/env python3
"""Ring slack of random admitted mixes under the engine scheduler."""

import os
import sys
import time

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))

from cor_model import search, search_sched  # noqa: E402

SIZES = (256, 512, 768, 1024, 1536, 2048, 3072, 4096)
MIXES = 1000
MIN_LOAD = 0.6
PERIODS = 24
MAX_FAST_BLOCKS = 3000
OVERHEADS = (0, 300)
SEED_BASE = 7100


def fits(cfg, M):
    return M % cfg.nf == 0 and (M // cfg.nf) % 16 == 0 and search.commit_reason(cfg, M) == search.COMMIT_OK


def random_config(rng, M):
    """A configuration of any shape that the commit checks accept."""
    while True:
        ndm = int(rng.choice([1, 2, 3, 14, 33, 64, 65, 100, 128, 192, 256, 500, 1000, 2048]))
        step = int(rng.integers(0, 2049))
        top = max(0, (4095 << 8) - (ndm - 1) * step)
        cfg = search.SearchConfig(
            ndm=ndm,
            dm0=int(rng.integers(0, top + 1)) if rng.random() < 0.3 else 0,
            dm_step=step,
            nf=int(rng.choice([1, 2, 4, 8, 16])),
            nt=int(rng.choice([1, 2, 4, 8, 16, 32, 64])),
            nsk=int(rng.choice(search.SK_WINDOWS)),
        )
        if fits(cfg, M):
            return cfg


def fast_config(rng, M):
    """A fast instance of few trials, whose block period is short against long foreign jobs."""
    while True:
        cfg = search.SearchConfig(
            ndm=int(rng.choice([1, 2, 3, 8, 14, 20])),
            dm0=int(rng.integers(0, 1 << 16)),
            dm_step=int(rng.choice([0, 256, 1024, 2048])),
            nf=1,
            nt=int(rng.choice([1, 2])),
            nsk=int(rng.choice(search.SK_WINDOWS)),
        )
        if fits(cfg, M):
            return cfg


def long_config(rng, M):
    """A slow instance whose jobs of 64 trials over all channels are the longest possible."""
    return search.SearchConfig(ndm=int(rng.choice([64, 128, 192])), dm0=0, dm_step=256, nf=1,
                               nt=int(rng.choice([16, 32, 64])), nsk=1024)


def draw_mix(rng):
    """An admitted mix of one to four instances with a load of at least MIN_LOAD."""
    while True:
        M = int(rng.choice(SIZES))
        if rng.random() < 0.5:
            configs = [random_config(rng, M) for _ in range(int(rng.integers(1, 5)))]
        else:
            configs = [fast_config(rng, M)] + [long_config(rng, M) for _ in range(int(rng.integers(1, 4)))]
        total = sum(search.load(cfg) for cfg in configs)
        if total <= search.LOAD_LIMIT and total >= MIN_LOAD * search.LOAD_LIMIT:
            return M, configs


def run_length(M, configs):
    """Clocks of a run, PERIODS of the slowest block period, capped for the fastest instance."""
    periods = [64 * cfg.nt * M for cfg in configs]
    return min(PERIODS * max(periods), MAX_FAST_BLOCKS * min(periods) + 2 * max(periods))


def main():
    seed = int(sys.argv[2]) if len(sys.argv) > 2 else 1
    rng = np.random.default_rng(SEED_BASE + seed)
    started = time.time()
    failures = 0
    worst = (0.0, None)
    least = (float("inf"), None)
    blocks = 0
    for number in range(MIXES):
        M, configs = draw_mix(rng)
        periods = [64 * cfg.nt * M for cfg in configs]
        starts = [int(rng.integers(0, period)) for period in periods]
        sk = bool(rng.random() < 0.5)
        overhead = int(rng.choice(OVERHEADS))
        streams = [search_sched.Stream(cfg, start, sk) for cfg, start in zip(configs, starts)]
        result = search_sched.simulate(streams, M, run_length(M, configs), overhead=overhead)
        counts = [sum(1 for record in result.blocks if record.inst == index) for index in range(len(configs))]
        blocks += sum(counts)
        load = sum(search.load(cfg) for cfg in configs) / search.ENGINE_LOAD
        label = (f"mix {number}: M {M}, load {load:.3f}, overhead {overhead}, SK wait {sk}, "
                 + ", ".join(f"(N_DM {cfg.ndm} N_f {cfg.nf} N_t {cfg.nt})" for cfg in configs))
        used = max(record.wait_blocks for record in result.blocks) if result.blocks else 0.0
        margin = min((record.deadline - record.finish) / record.period for record in result.blocks) \
            if result.blocks else float("inf")
        if used > worst[0]:
            worst = (used, label)
        if margin < least[0]:
            least = (margin, label)
        problems = []
        if result.overruns:
            problems.append(f"overruns {result.overruns[:3]}")
        if result.wait_violations:
            problems.append(f"bounded-wait violations {result.wait_violations[:3]}")
        if min(counts) < 2:
            problems.append(f"blocks searched {counts}")
        if problems:
            failures += 1
            print(f"sched_mix: FAIL, {label}: {'; '.join(problems)}", flush=True)
        if number % 25 == 0:
            print(f"sched_mix: {number} of {MIXES} mixes, worst slack used {worst[0]:.2f} blocks, "
                  f"{time.time() - started:.0f} s", flush=True)

    print(f"sched_mix: {MIXES} admitted mixes, {blocks} blocks searched", flush=True)
    print(f"sched_mix: worst slack used {worst[0]:.2f} blocks, in {worst[1]}", flush=True)
    print(f"sched_mix: least slack left {least[0]:.2f} blocks, in {least[1]}", flush=True)
    if failures:
        print(f"sched_mix: {failures} mixes failed", flush=True)
        print("TEST FAILED")
        return 1
    print("sched_mix: every mix ran without overrun and within the bounded wait", flush=True)
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
