#!/usr/bin/env python3
"""Top-level voltage ring test: memory contents and slot order against the model."""

import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "tb"))

import cor_tb_io as io  # noqa: E402
import gen  # noqa: E402
from cor_model import ring  # noqa: E402

BEAT_BYTES = 64


def read_dump(path):
    """Memory dump lines 'address data' as a dict of address to 64 bytes."""
    beats = {}
    with open(path, encoding="ascii") as handle:
        for line in handle:
            fields = line.split()
            if len(fields) == 2:
                beats[int(fields[0], 16)] = int(fields[1], 16).to_bytes(BEAT_BYTES, "little")
    return beats


def ring_images(frames, base=None, seg_log2=None, nseg=None):
    """Expected ring with the unknown content of invalid frames filled two ways.

    Bytes that differ between the two images come from frames without content.
    The ring settings default to this test's.
    """
    base = gen.RING_BASE if base is None else base
    seg_log2 = gen.SEG_LOG2 if seg_log2 is None else seg_log2
    nseg = gen.NSEG if nseg is None else nseg
    images = []
    for fill in (0x00, 0xFF):
        frames_bytes = []
        for frame in frames:
            if frame.chan8 is None:
                data = bytes([fill]) * (4 * frame.M)
            else:
                data = ring.frame_bytes(frame.chan8)
            frames_bytes.append((frame.number, frame.epoch, data))
        images.append(ring.expected_ring(frames_bytes, base, seg_log2, nseg))
    return images


def compare(verdict, image, other, memory, segments=None):
    """Count beats of the dump that differ from the model, by more than one LSB, in bytes it knows."""
    mismatches = 0
    for segment, data in image.memory.items():
        if segments is not None and segment not in segments:
            continue
        for offset in range(0, image.seg_bytes, BEAT_BYTES):
            if not any(image.written[segment][offset:offset + BEAT_BYTES]):
                continue
            address = image.address(segment, offset)
            got = memory.get(address)
            if got is None:
                mismatches += 1
                continue
            for index in range(BEAT_BYTES):
                want = data[offset + index]
                # The 8-bit output may differ from the model's rounding by one LSB
                step = ((got[index] - want + 128) & 0xFF) - 128
                if want == other.memory[segment][offset + index] and abs(step) > 1:
                    if mismatches < 10:
                        verdict.info(f"beat at {address:#x} differs from the model")
                    mismatches += 1
                    break
    return mismatches


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    verdict = io.Verdict("top_ring")
    config, beats = gen.stimulus(seed)
    result = io.model_stream(beats, config)
    image, other = ring_images(result.frames)
    verdict.info(f"model: {len(result.frames)} frames, slots {image.slots}")

    memory = read_dump(os.path.join(outdir, "ring.txt"))
    mismatches = compare(verdict, image, other, memory)
    verdict.check(mismatches == 0, f"{mismatches} ring beats differ from the model")

    regs = io.read_regs(outdir)
    verdict.check(regs.get("RING_DROP_COUNT") == 0, f"RING_DROP_COUNT {regs.get('RING_DROP_COUNT')}")
    verdict.check(regs.get("RING_SLOT") == image.current_slot,
                  f"RING_SLOT {regs.get('RING_SLOT')}, model {image.current_slot}")
    status = regs.get("RING_STATUS", 0)
    verdict.check(status & 1 == 1, f"RING_STATUS {status:#x} running")
    verdict.check((status >> 16) & 0x3FF == image.current_segment,
                  f"current segment {(status >> 16) & 0x3FF}, model {image.current_segment}")
    written = len(result.frames) * 4 * config.M
    verdict.check(regs.get("mem_bytes_written") == written,
                  f"{regs.get('mem_bytes_written')} bytes written, model {written}")
    verdict.finish()


if __name__ == "__main__":
    main()
