#!/usr/bin/env python3
"""Top-level mode change test: 4,096 to 768 and back under continuous input."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "tb"))

import cor_tb_io as io  # noqa: E402
from cor_model import channelizer  # noqa: E402

OLD_HOPS = 24
NEW_HOPS = 32
BACK_HOPS = 20


def plan(seed):
    """Configurations, beats and the beats at which the two commits are issued."""
    rng = np.random.default_rng(5000 + seed)
    wide = io.channel_config(4096)
    narrow = io.channel_config(768)
    first_commit = OLD_HOPS * 1024 + 512
    second_commit_offset = NEW_HOPS * 192 + 96
    total = first_commit + 1024 + second_commit_offset + 192 + BACK_HOPS * 1024
    count = 3 * total
    x = io.tone_samples(count, 0.1234, 20.0) + io.random_samples(rng, count, 20.0)
    y = io.tone_samples(count, -0.3123, 20.0) + io.random_samples(rng, count, 20.0)
    x = np.clip(x, -128, 127)
    y = np.clip(y, -128, 127)

    # Noise fills every channel at an output rms of 24, so that the first new hop can be
    # told from the 8-bit frames
    wide = io.fit_rms(wide, x, y, 24.0)
    narrow = io.fit_rms(narrow, x, y, 24.0)
    beats = channelizer.make_beats(x, y)
    first = channelizer.change_beat(beats, first_commit, 4096)
    second_commit = first + second_commit_offset
    second = channelizer.change_beat(beats, second_commit, 768, first)
    changes = [channelizer.ModeChange(first, narrow), channelizer.ModeChange(second, wide)]
    return wide, narrow, beats, (first_commit, second_commit), changes


def mode_registers(script, config):
    code = channelizer.size_code(config.M)
    script.write(io.CHAN_MODE, code | io.SWAP_COEF | io.SWAP_GAIN)
    script.write(io.CHAN_SCALE, config.fft_scale)
    script.write(io.CHAN_SHIFT, config.pfb_shift | (config.req_shift << 8))


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    wide, narrow, beats, commits, changes = plan(seed)
    io.write_beats(os.path.join(outdir, "beats.txt"), beats)
    script = io.Script()
    io.load_mode(script, wide)
    script.poll(io.CHAN_STATUS, 0, io.STATUS_PENDING, io.COMMIT_CLOCKS)

    # Load the 768 coefficients into the shadow bank before the stream starts. The gains
    # wait until CHAN_ACTIVE shows the new banks, which happens once the first frame starts,
    # because until then the bank a gain write reaches is not specified.
    io.load_mode(script, narrow, commit=False, load_gains=False)
    script.add("adc", "beats.txt")
    script.poll(io.CHAN_ACTIVE, channelizer.size_code(4096) | 0x300, 0x307, 8 * 1024)
    io.load_gains_only(script, narrow)
    script.add("wait_beats", commits[0])
    script.log("commit 4096 -> 768")
    script.write(io.CHAN_COMMIT, 1)
    script.poll(io.CHAN_STATUS, 0, io.STATUS_PENDING, 4096)
    script.read(io.CHAN_STATUS, "STATUS_AFTER_FIRST")

    # Swap back to the 4,096 banks, which still hold their tables
    mode_registers(script, wide)
    script.add("wait_beats", commits[1])
    script.log("commit 768 -> 4096")
    script.write(io.CHAN_COMMIT, 1)
    script.poll(io.CHAN_STATUS, 0, io.STATUS_PENDING, 2048)
    script.read(io.CHAN_STATUS, "STATUS_AFTER_SECOND")
    script.add("wait_adc")
    script.add("wait_clocks", 12000)
    script.read(io.CHAN_ACTIVE, "CHAN_ACTIVE")
    script.read(io.FRAME_COUNT, "FRAME_COUNT")
    script.read(io.CHAN_STATUS, "STATUS_END")
    script.read(io.FRAME_DROP_COUNT, "FRAME_DROP_COUNT")
    script.add("stats")
    script.save(outdir)
    print(f"gen: {len(beats)} beats, changes land at beats {[c.beat for c in changes]}",
          flush=True)


if __name__ == "__main__":
    main()
