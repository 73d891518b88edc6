#!/usr/bin/env python3
"""Write a normalizer stream that runs past the ring while its oldest block stays unread."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "normalize"))
import gen  # noqa: E402

RING_SAMPLES = 16384

# One stream of 16 channels with the oldest unread block held at 0, a sample every
# nine clocks as the statistics need. It ends two tiles past the ring, because the
# faulted writer empties no tile and a third one would overflow the corner turn.
gen.STREAMS = [
    dict(channels=16, samples=RING_SAMPLES + 32, log2=2, base=0xA0_0000_0000, busy=0, sk=0, code=0,
         zdm=0, nt=1, nf=1, spacing=9),
]
gen.OLDEST_LAG_BLOCKS = 1 << 20

if __name__ == "__main__":
    gen.main()
