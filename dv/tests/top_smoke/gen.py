#!/usr/bin/env python3
"""Top-level smoke test: stimulus and script."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "tb"))

import cor_tb_io as io  # noqa: E402
from cor_model import channelizer  # noqa: E402

M = 256
FRAMES = 5
CAPS_VALUE = 0x0400404C


def stimulus(seed):
    """Beats and channelizer of this seed: a tone in low-level noise."""
    rng = np.random.default_rng(seed)
    config = io.channel_config(M)
    nbeats = io.stream_clocks(config, FRAMES)
    count = 3 * nbeats
    channel = int(rng.integers(8, M - 8))
    tone = io.tone_samples(count, channel / M, 40.0, rng.uniform(0, 2 * np.pi))
    x = np.clip(tone + io.random_samples(rng, count, 4.0), -128, 127)
    y = np.clip(tone * 1j + io.random_samples(rng, count, 4.0), -128, 127)
    config = io.fit_gain(config, x, y)
    beats = channelizer.make_beats(x, y, start_count=int(rng.integers(0, 1 << 40)) * 3)
    return config, beats


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    config, beats = stimulus(seed)
    io.write_beats(os.path.join(outdir, "beats.txt"), beats)

    script = io.Script()
    script.log("identification")
    script.expect(io.ID, io.ID_VALUE)
    script.expect(io.VERSION, 0x00010001)
    script.expect(io.CAPS, CAPS_VALUE)
    script.write(io.SCRATCH, 0xA5C3_0F96)
    script.expect(io.SCRATCH, 0xA5C3_0F96)
    io.load_mode(script, config)
    script.poll(io.CHAN_STATUS, 0, io.STATUS_PENDING, io.COMMIT_CLOCKS)
    script.expect(io.CHAN_STATUS, 0, io.STATUS_REFUSED)
    script.log("streaming")
    script.add("adc", "beats.txt")
    script.add("wait_adc")
    script.add("wait_frames", io.STARTUP_INVALID + FRAMES, 20000)
    script.log("mode and epoch once the new mode's frames run")
    script.expect(io.CHAN_ACTIVE, channelizer.size_code(M) | 0x300, 0x307)
    script.expect(io.CHAN_STATUS, 0x100, 0xFF07)
    for name, addr in (("FRAME_COUNT", io.FRAME_COUNT), ("GAP_COUNT", io.GAP_COUNT),
                       ("FRAME_DROP_COUNT", io.FRAME_DROP_COUNT),
                       ("PFB_SAT_COUNT", io.PFB_SAT_COUNT), ("REQ_SAT_COUNT", io.REQ_SAT_COUNT)):
        script.read(addr, name)
    script.add("stats")
    script.save(outdir)
    print(f"gen: M = {M}, {len(beats)} beats, {FRAMES} frames expected", flush=True)


if __name__ == "__main__":
    main()
