"""Ring writer model tests."""

import sys

import numpy as np
from common import Checks

from cor_model import checker, ring


def main():
    checks = Checks("ring")
    rng = np.random.default_rng(9)

    # Lay out one frame's bytes as the stream beats carry them
    M = 256
    chan8 = rng.integers(-128, 128, size=(2, M)) + 1j * rng.integers(-128, 128, size=(2, M))
    data = ring.frame_bytes(chan8)
    checks.check("a frame is 4M bytes", len(data) == 4 * M)
    beats = b"".join(
        checker.pack_beat(chan8[:, 4 * j:4 * j + 4]).to_bytes(16, "little") for j in range(M // 4)
    )
    checks.check("frame bytes follow tdata byte lanes", data == beats)

    # Fill segments with 768-channel frames that straddle segment ends
    frame_len = 4 * 768
    seg = 1 << 16
    frames = [(n, 0 if n < 40 else 1, bytes([n]) * frame_len) for n in range(90)]
    old_stream = b"".join(payload for _, epoch, payload in frames if epoch == 0)
    new_stream = b"".join(payload for _, epoch, payload in frames if epoch == 1)
    image = ring.expected_ring(frames, 0x40000, 16, 4, pinned=[2])
    entries = image.entries
    checks.check(
        "slots skip the pinned segment and wrap",
        image.slots == [(0, 0), (1, 1), (2, 3), (3, 0), (4, 1)],
        f"{image.slots}",
    )
    checks.check("pinned segment never written", entries[2] is None and 2 not in image.memory)
    checks.check(
        "mode change closes slot 1 early",
        image.memory[1] is not None and entries[1].seq == 4,
    )
    checks.check(
        "new epoch starts a slot at offset 0",
        entries[3].seq == 2 and entries[3].first_frame == 40 and entries[3].frame_offset == 0
        and entries[3].epoch == 1 and entries[3].valid_bytes == seg and entries[3].closed,
        f"{entries[3]}",
    )
    checks.check("slot 2 holds the new stream start", bytes(image.memory[3]) == new_stream[:seg])
    straddle = 40 + seg // frame_len + 1
    checks.check(
        "wrapped slot 3 starts mid-frame, first frame at the straddle offset",
        entries[0].seq == 3 and entries[0].first_frame == straddle
        and entries[0].frame_offset == (straddle - 40) * frame_len - seg,
        f"{entries[0]}",
    )
    checks.check("wrapped slot overwrites the oldest segment", bytes(image.memory[0]) == new_stream[seg:2 * seg])
    rest = new_stream[2 * seg:]
    checks.check(
        "open slot holds the tail",
        not entries[1].closed and entries[1].valid_bytes == len(rest)
        and bytes(image.memory[1][:len(rest)]) == rest,
        f"{entries[1]}",
    )
    early = len(old_stream) - seg
    checks.check(
        "bytes past the open slot still hold the early-closed slot",
        bytes(image.memory[1][len(rest):early]) == old_stream[seg + len(rest):],
    )
    checks.check("current slot and segment", image.current_slot == 4 and image.current_segment == 1)
    checks.check("segment address", image.address(3, 5) == 0x40000 + 3 * seg + 5)

    # Check the early close on its own
    image = ring.expected_ring(frames[:45], 0, 16, 8)
    entry = image.entries[1]
    checks.check(
        "early-closed slot keeps its byte count and first frame",
        entry.closed and entry.valid_bytes == early and entry.first_frame == seg // frame_len + 1
        and entry.frame_offset == (seg // frame_len + 1) * frame_len - seg,
        f"{entry}",
    )

    # Drop a frame from the ring
    image = ring.expected_ring(frames[:30], 0, 16, 8, dropped=[25])
    checks.check("a dropped frame marks its slot", image.entries[1].dropped and not image.entries[0].dropped)
    kept = b"".join(payload for number, _, payload in frames[:30] if number != 25)
    checks.check("a dropped frame takes no space", bytes(image.memory[1][:len(kept) - seg]) == kept[seg:])

    # Refuse bad configurations
    for label, args in (("segment too small", (0, 15, 4)), ("one segment", (0, 16, 1)), ("unaligned base", (4096, 16, 4))):
        try:
            ring.expected_ring(frames[:2], *args)
            checks.check(f"{label} refused", False)
        except ValueError:
            checks.check(f"{label} refused", True)
    return checks.finish()


if __name__ == "__main__":
    sys.exit(main())
