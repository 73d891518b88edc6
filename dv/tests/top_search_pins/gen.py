#!/usr/bin/env python3
"""Pin test: the admission test with C's pinned span, its dump and the review's quota cut."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "top_search_admission"))

import gen  # noqa: E402

if __name__ == "__main__":
    gen.PINS = True
    gen.main()
