#!/usr/bin/env python3
"""Top-level gap test: count gaps in mid-hop and on a hop boundary, one-polarization beats."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "tb"))

import cor_tb_io as io  # noqa: E402
from cor_model import channelizer  # noqa: E402

M = 256
HOPS = 90


def stimulus(seed):
    """Noise with a mid-hop gap, a hop-boundary gap, a one-polarization beat and idle clocks."""
    rng = np.random.default_rng(4000 + seed)
    config = io.channel_config(M)
    per_hop = channelizer.hop_beats(M)
    count = 3 * HOPS * per_hop
    x = io.random_samples(rng, count, 20.0)
    y = io.random_samples(rng, count, 20.0)
    config = io.fit_gain(config, x, y, peak=100)
    beats = channelizer.make_beats(x, y, start_count=3 * 1000)
    mid_hop = 20 * per_hop + int(rng.integers(2, per_hop - 2))
    boundary = 40 * per_hop
    one_pol = 60 * per_hop + int(rng.integers(2, per_hop - 2))
    beats = channelizer.jump_count(beats, mid_hop, 3 * int(rng.integers(5, 500)))
    beats = channelizer.jump_count(beats, boundary, -3 * int(rng.integers(5, 500)))
    beats = channelizer.drop_polarization(beats, one_pol, "xy"[seed % 2])
    beats = channelizer.insert_idle(beats, 30 * per_hop + 7, 5)
    return config, beats


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    config, beats = stimulus(seed)
    result = io.model_stream(beats, config, compute=False)
    io.write_beats(os.path.join(outdir, "beats.txt"), beats)
    script = io.Script()
    script.add("axil_timing", 3, 70)
    io.load_mode(script, config)
    script.poll(io.CHAN_STATUS, 0, io.STATUS_PENDING, io.COMMIT_CLOCKS)
    script.add("adc", "beats.txt")
    script.add("wait_adc")
    script.add("wait_frames", result.frame_count, 20000)
    for name in ("GAP_COUNT", "ONEPOL_COUNT", "GAP_EXP_LO", "GAP_EXP_HI", "GAP_SEEN_LO",
                 "GAP_SEEN_HI", "FRAME_COUNT", "FRAME_DROP_COUNT", "IRQ_STATUS"):
        script.read(getattr(io, name), name)
    script.log("interrupt line")
    script.write(io.IRQ_ENABLE, 0x1)
    script.add("expect_irq", 1)
    script.write(io.IRQ_STATUS, 0xFF)
    script.add("expect_irq", 0)
    script.expect(io.IRQ_STATUS, 0, 0x3)
    script.write(io.IRQ_ENABLE, 0)
    script.add("stats")
    script.save(outdir)
    print(f"gen: {len(beats)} clocks, {result.ingest.gap_count} gaps, "
          f"{result.frame_count} frames", flush=True)


if __name__ == "__main__":
    main()
