#!/usr/bin/env python3
"""Mode search test: the filterbank ring of the old and the new stream against the model."""

import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "top_search_pulse"))
sys.path.insert(0, HERE)

import gen  # noqa: E402
import iso_stim as iso  # noqa: E402
import search_stim as ss  # noqa: E402
from search_stim import channelizer, io, search  # noqa: E402
from cor_model import checker  # noqa: E402

# The detector's squarers lie within one LSB of the nominal power, which can move a
# normalized sample by one code
SAMPLE_TOLERANCE = 1


def compare_tiles(verdict, label, memory, base, out, tiles):
    """Compare whole row tiles of a stream with the ring, returning the tiles that differ."""
    channels = out.shape[1]
    bad = []
    off_by_one = 0
    for tile in tiles:
        t = np.arange(search.TILE * tile, search.TILE * (tile + 1))
        address = search.ring_address(t[:, None], np.arange(channels)[None, :], channels, base)
        seen = np.zeros(address.shape, dtype=np.int64)
        missing = False
        for index, byte_address in np.ndenumerate(address):
            beat = memory.get(int(byte_address) & ~(search.BEAT_BYTES - 1))
            if beat is None:
                missing = True
                break
            value = beat[int(byte_address) % search.BEAT_BYTES]
            seen[index] = value - 256 if value >= 128 else value
        if missing:
            bad.append((tile, "never written"))
            continue
        error = np.abs(seen - out[t])
        off_by_one += int((error == 1).sum())
        if error.max() > SAMPLE_TOLERANCE:
            bad.append((tile, f"{int((error > SAMPLE_TOLERANCE).sum())} samples off by more than "
                              f"{SAMPLE_TOLERANCE}"))
    verdict.info(f"{label}: {len(tiles)} tiles compared, {off_by_one} samples off by one")
    return bad


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    verdict = io.Verdict("top_mode_search")
    old, new, tables, beats, commit, landing, samples = gen.plan(seed)
    inst = gen.instance()
    cfg = inst.cfg
    regs = io.read_regs(outdir)
    path = os.path.join(outdir, "ring.txt")
    if not os.path.exists(path):
        verdict.check(False, "ring.txt is missing")
        verdict.finish()
    commit_beat = regs.get("commit_beats")
    verdict.check(commit_beat is not None and channelizer.change_beat(beats, commit_beat, gen.OLD_M) == landing,
                  f"commit at beat {commit_beat} lands at beat {landing}, as planned")

    # Channel stream across the change, with the design's first new hop
    received, _ = io.received_frames(outdir)
    changes = [channelizer.ModeChange(0, old, ss.FIRST_HOP), channelizer.ModeChange(landing, new)]
    hops, result, report = checker.check_mode_changes(received, beats, old, changes, tolerance=iso.CHANNEL_LSB,
                                                      allow_drops=False, max_tail=0)
    verdict.extend(report.errors)
    verdict.check(not report.errors, f"channel stream: first hops {hops}, {len(report.matched)} frames "
                  f"match the model")
    epochs = sorted({frame.epoch for frame in result.frames})
    old_frames = [frame for frame in result.frames if frame.epoch == epochs[0]]
    new_frames = [frame for frame in result.frames if frame.epoch == epochs[-1]]
    verdict.check(len(old_frames) == samples, f"{len(old_frames)} old-mode frames, {samples} planned")

    # Streams start at frame 0 and at the first new-mode frame
    old_start = regs.get("OLD_START_FRAME")
    new_start = regs.get(f"inst{gen.INDEX}_START_FRAME")
    verdict.check(old_start == old_frames[0].number, f"old START_FRAME {old_start}, model "
                  f"{old_frames[0].number}")
    verdict.check(new_start == new_frames[0].number, f"new START_FRAME {new_start}, model "
                  f"{new_frames[0].number}")

    # Model samples of both streams, every old-mode frame one sample
    old_out, old_excised = ss.normalized_samples(old_frames, cfg)
    new_out, new_excised = ss.normalized_samples(new_frames, cfg)
    excised = regs.get(f"inst{gen.INDEX}_EXCISED_COUNT")
    verdict.check(excised == old_excised + new_excised,
                  f"EXCISED_COUNT {excised}, model {old_excised} + {new_excised}")
    verdict.info(f"old stream {old_out.shape[0]} samples of {old_out.shape[1]} channels, new stream "
                 f"{new_out.shape[0]} samples of {new_out.shape[1]} channels")

    # The new stream's tiles, then the old tiles that it has not overwritten, the last old one included
    memory = io.read_memory(path, search.BEAT_BYTES)
    base = inst.window_base
    new_tiles = new_out.shape[0] // search.TILE
    bad = compare_tiles(verdict, "new stream", memory, base, new_out, range(new_tiles))
    verdict.check(not bad, f"new stream: tiles 0 to {new_tiles - 1} match the model {bad[:4]}")
    covered = base + new_out.shape[1] * search.TILE * new_tiles
    old_tiles = old_out.shape[0] // search.TILE
    first = -(-(covered - base) // (old_out.shape[1] * search.TILE))
    verdict.check(first < old_tiles - 1, f"old tiles {first} to {old_tiles - 1} lie past the new stream")
    bad = compare_tiles(verdict, "old stream", memory, base, old_out, range(first, old_tiles))
    verdict.check(not bad, f"old stream: tiles {first} to {old_tiles - 1} match the model, the last one "
                  f"holding the last old-mode sample {old_out.shape[0] - 1} {bad[:4]}")
    state = regs.get(f"inst{gen.INDEX}_STATE", 0)
    verdict.check(state & (ss.STATE_MASK | ss.FAULT_MASK) == ss.STATE_RUNNING, f"instance running (STATE {state:#x})")
    verdict.finish()


if __name__ == "__main__":
    main()
