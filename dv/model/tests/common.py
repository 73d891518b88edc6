"""Shared helpers of the model tests."""

import os
import sys

# Keep numerical libraries to two threads on the shared machine
for variable in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(variable, "2")

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.dirname(HERE))


class Checks:
    """Collects named checks and prints each result as it runs."""

    def __init__(self, name):
        self.name = name
        self.failed = 0
        self.passed = 0

    def check(self, label, condition, detail=""):
        status = "ok  " if condition else "FAIL"
        print(f"[{self.name}] {status} {label}{': ' + detail if detail else ''}", flush=True)
        if condition:
            self.passed += 1
        else:
            self.failed += 1
        return condition

    def finish(self):
        print(f"[{self.name}] {self.passed} passed, {self.failed} failed", flush=True)
        return 1 if self.failed or not self.passed else 0
