#!/usr/bin/env python3
"""SK test: spectral kurtosis flags and zero-DM subtraction at M = 768."""

import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "top_search_pulse"))

import search_stim as ss  # noqa: E402
from search_stim import channelizer, io, kurtosis, search  # noqa: E402

M = 768
INDEX = 1
BLOCKS = 6
SNR = 12.0
SK_LOW = kurtosis.bound_code(0.5)
SK_HIGH = kurtosis.bound_code(1.8)

# Make the pulse in the flagged window strong enough that the search without
# SK finds it on every seed
HIDDEN_SNR = 18.0

# Burst interference in window 4: every fourth group of four frames carries
# six times the noise power over the whole band. The bursts start after the
# window's second pulse has passed the bottom of the band, so that the model
# without SK still finds that pulse, and end before the window does.
BURST_WINDOW = 4
BURST_START = 96
BURST_EDGE = 24
BURST_FRAMES = 4
BURST_GAIN = np.sqrt(5.0)

# Steady tones in two channelizer channels for the whole stream, each with
# 40 times the noise power of its channel, so that every window of the
# instance channels they fall in tests low
TONE_CHANNELS = (200, 603)
TONE_RISE = 40.0

# Required distance of every window's SK from a bound, relative
MARGIN = 0.1


def instance():
    cfg = search.SearchConfig(ndm=16, dm0=0, dm_step=2048, nt=1, nf=2, nsk=256, norm_log2=5,
                              sk_enable=True, sk_low=SK_LOW, sk_high=SK_HIGH, zero_dm=True,
                              snr_thresh=6 << 8, dump_thresh=0xFFFF, box_shift=0, warmup=2,
                              dm_tol=3, time_tol=8, width_tol=2, block_quota=16)
    return ss.Instance(cfg, ss.window_of(INDEX))


def pulses():
    """One pulse in block 2, clear of the burst, and one inside the flagged window 4.

    Frames count from the first frame after the startup mode change, which
    is the stream's F0. The second pulse reaches the bottom of the band
    before the bursts start, and every sample of it lies in the window.
    """
    return [
        ss.Pulse(frame=2 * search.BLOCK + 96, delay=53.6, width=4, snr=SNR),
        ss.Pulse(frame=BURST_WINDOW * search.BLOCK + 8, delay=71.2, width=4, snr=HIDDEN_SNR),
    ]


def burst_frames():
    first = BURST_WINDOW * search.BLOCK + BURST_START
    last = (BURST_WINDOW + 1) * search.BLOCK - BURST_EDGE
    return [frame for frame in range(first, last) if (frame // BURST_FRAMES) % 4 == 0]


def stimulus():
    inst = instance()
    config = ss.channel_config(M)
    table = ss.delay_table(M)
    frames = ss.stream_frames(BLOCKS, inst.cfg.nt)
    return inst, config, table, pulses(), frames


def model_frames(seed, config, table, chosen, frames):
    """Channelizer frames and beats of noise, pulses, tones and the burst."""
    x, y = ss.adc_stream(seed, config, table, chosen, frames)
    rng = np.random.default_rng(ss.SEED_BASE + 500 + seed)
    hop = channelizer.hop(M)
    centre = channelizer.TAPS * M // 2 - hop // 2
    sigma = ss.NOISE_RMS * BURST_GAIN
    amplitude = ss.tone_amplitude(config, TONE_RISE)
    n = np.arange(x.shape[0])
    streams = []
    for value in (x, y):
        value = value.astype(np.complex128)
        for channel in TONE_CHANNELS:
            value += amplitude * np.exp(2j * np.pi * channel * n / M + 1j * rng.uniform(0.0, 2.0 * np.pi))
        for frame in burst_frames():
            first = (frame - ss.STARTUP_INVALID) * hop + centre
            value[first:first + hop] += rng.normal(0.0, sigma, hop) + 1j * rng.normal(0.0, sigma, hop)
        real = np.clip(np.rint(value.real), -128, 127)
        imag = np.clip(np.rint(value.imag), -128, 127)
        streams.append(real + 1j * imag)
    beats = channelizer.make_beats(streams[0], streams[1])
    change = channelizer.ModeChange(0, config, ss.FIRST_HOP)
    result = channelizer.run_stream(beats, config, [change])
    return result.frames, beats


def check_margins(sk):
    """Problems where a window's SK lies too close to a bound for the detector's tolerance."""
    low = SK_LOW / kurtosis.SK_ONE
    high = SK_HIGH / kurtosis.SK_ONE
    problems = []
    for (window, channel), value in np.ndenumerate(sk.estimate):
        if np.isnan(value):
            continue
        near_low = low * (1 - MARGIN) < value < low * (1 + MARGIN)
        near_high = high * (1 - MARGIN) < value < high * (1 + MARGIN)
        if near_low or near_high:
            problems.append(f"window {window} channel {channel} SK {value:.3f}")
    return problems


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    inst, config, table, chosen, frames = stimulus()
    cfg = inst.cfg
    model, beats = model_frames(seed, config, table, chosen, frames)
    io.write_beats(os.path.join(outdir, "beats.txt"), beats)
    sk = ss.sk_result(model, 0, cfg)
    flagged = [int(count) for count in sk.flags.sum(axis=1)]
    print(f"gen: {len(beats)} beats, {len(model)} frames, flagged channels per window {flagged}, "
          f"SK_FLAG_COUNT {sk.flag_count}", flush=True)
    for window in range(sk.estimate.shape[0]):
        print(f"gen: window {window} SK {np.nanmin(sk.estimate[window]):.3f} to "
              f"{np.nanmax(sk.estimate[window]):.3f}", flush=True)
    problems = check_margins(sk)
    for problem in problems[:8]:
        print(f"gen: too close to a bound: {problem}", flush=True)
    if problems:
        sys.exit(f"gen: {len(problems)} windows lie within {100 * MARGIN:.0f}% of an SK bound")
    blocks = ss.expected_blocks(frames, cfg, 0)
    _, _, result, _ = ss.model_search(model, 0, cfg, table, integer=True, blocks=blocks)
    for candidate in result.queued:
        print(f"gen: model candidate {ss.describe(candidate)}", flush=True)

    script = ss.channel_setup(config, table)
    script.add("mem_latency", 100, 100, 8)
    ss.write_instance(script, INDEX, inst)
    ss.commit(script, INDEX, ss.COMMIT_OK, ss.STATE_RUNNING)
    script.add("adc", "beats.txt")
    script.add("wait_adc")
    script.log(f"waiting for {blocks} blocks")
    script.poll(ss.inst_reg(INDEX, ss.BLOCK_COUNT), blocks, 0xFFFFFFFF, 400000)
    script.add("wait_clocks", 2000)
    ss.read_counters(script, INDEX)
    script.read(ss.inst_reg(INDEX, ss.SK_FLAG_COUNT), f"inst{INDEX}_SK_FLAG_COUNT")
    ss.read_candidates(script, INDEX, min(len(result.queued) + 8, search.QUEUE_DEPTH))
    script.add("stats")
    script.save(outdir)


if __name__ == "__main__":
    main()
