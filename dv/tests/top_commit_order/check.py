#!/usr/bin/env python3
"""Commit order test: every requester's outcome in each round against the admission model."""

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "top_search_pulse"))
sys.path.insert(0, HERE)

import gen  # noqa: E402
from search_stim import io  # noqa: E402


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    verdict = io.Verdict("top_commit_order")
    regs = io.read_regs(outdir)
    for case in gen.rounds(seed):
        verdict.section("reset_values" if case.reset else "bus_order")
        failures = []
        for tag, (value, mask) in gen.expected_regs(case).items():
            seen = regs.get(f"r{case.number}_{tag}")
            if seen is None:
                failures.append(f"{tag} not read")
            elif seen & mask != value & mask:
                failures.append(f"{tag} {seen & mask:#x}, expected {value & mask:#x}")
        expected = "reset values" if case.reset else gen.outcome(case)
        verdict.check(not failures, f"{gen.describe(case)}: expected {expected}"
                      + (f"; seen {'; '.join(failures)}" if failures else ""))
    verdict.finish()


if __name__ == "__main__":
    main()
