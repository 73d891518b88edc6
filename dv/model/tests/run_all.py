#!/usr/bin/env python3
"""Run every model test."""

import importlib
import sys
import time
import traceback

import common  # noqa: F401  sets the import path

TESTS = (
    "test_quant",
    "test_arith",
    "test_stream",
    "test_synthesis",
    "test_ring",
    "test_trigger",
    "test_search",
    "test_search_sched",
    "test_search_pulse",
    "test_kurtosis",
    "test_tree",
    "test_stokes",
    "test_stokes_stream",
)


def main():
    failed = []
    for name in TESTS:
        started = time.time()
        print(f"running {name}", flush=True)
        try:
            code = importlib.import_module(name).main()
        except Exception:
            traceback.print_exc()
            code = 1
        print(f"{name}: {'passed' if code == 0 else 'FAILED'} in {time.time() - started:.1f} s", flush=True)
        if code:
            failed.append(name)
    if failed:
        print(f"model tests failed: {' '.join(failed)}")
        return 1
    print(f"all {len(TESTS)} model tests passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
