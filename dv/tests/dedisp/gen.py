#!/usr/bin/env python3
"""Scenario, delay table and filterbank rings for the dedispersion engine test."""

import json
import sys
from pathlib import Path

import numpy as np

NUM_INST = 4
MAX_CHANNELS = 4096
RING_SAMPLES = 16384
BLOCK = 256
MODES = {256: 0, 512: 1, 768: 2, 1024: 3, 1536: 4, 2048: 5, 3072: 6, 4096: 7}
LOAD_MAX = (1 << 24) - 1


def job_sizes(ndm):
    jobs = -(-ndm // 64)
    quotient, extra = divmod(ndm, jobs)
    return [quotient + 1] * extra + [quotient] * (jobs - extra)


def delay_max(inst):
    return -(-(inst["dm0"] + (inst["ndm"] - 1) * inst["step"]) // 256)


def engine_load(inst, channels, mode):
    """Load in the admission's units, 2^24 for the whole engine."""
    tiles = -(-(delay_max(inst) + 256) // 16) + 1
    sizes = job_sizes(inst["ndm"])
    work = sum(max(128 * size, 9 * tiles) for size in sizes)
    overlap = sum(max(0, min(128 * size, 9 * tiles) - 64) for size in sizes)
    period = inst["period"] if inst["period"] else 64
    clocks = work * channels / 32 + overlap * mode / 256
    return min(LOAD_MAX, int(np.ceil(2**24 * clocks / (BLOCK * period))))


# Largest bottom delay the admission accepts, just below 4,096 samples
DM_TOP = (1 << 20) - 1

# SK flags: windows kept, channels per lookup word, share of flagged entries
SK_WINDOWS = 64
SK_WORD_CHANNELS = 32
SK_WORDS = MAX_CHANNELS // SK_WORD_CHANNELS
SK_FLAG_SHARE = 0.15

# Seeds whose engine clocks per block are checked against the admission charge
RATE_SEEDS = (4, 13, 19)

# Drain ready percentage of each seed, 70 unless listed
DRAIN_PERCENT = {15: 15, 16: 8, 18: 8}

# Grid changes: instance, block, clock offset from the block's first grant, new DM0 and step
GRID_SWITCH = {20: (0, 1, 0, 3000, 256), 21: (0, 1, 1, 3000, 256)}

# Delay bank swaps of a mode change that keeps M: the swap comes a set number
# of clocks after an instance takes its job of a given number, and each running
# instance restarts a set number of clocks after the swap, at most C/4 + 6 =
# 1,030 as the detector may hold it at M = 4,096. Instance, job, offset, each
# instance's restart lag, and the old-stream jobs that must drain whole in the
# hold: one in progress at the swap, or one taken after it.
BANK_SWAP = {22: (0, 3, 10, (1030, 0, 200, 600), "across"),
             23: (2, 2, 5, (0, 3, 1030, 0), "after")}

# Clocks after a restart in which the engine still sees the old stream's ring
# count, as the normalizer restarts its ring only after its statistics pipeline
# and the old stream's last tile write
RING_LAG = {24: 60}

# Engine reset of each seed: the grant it follows by 50 clocks, and its length
# in clocks
RESET = {8: (3, 3), 29: (3, 1)}


def scenario(seed, rng):
    """Instances of each seed: ndm, dm0, step (samples x 2^8), nf, blocks, period, restart.

    A positive restart restarts the instance 40 clocks after its job of that
    number is taken, a negative one during the drain of its job of that number.
    A queued restart lands in the very clock its job of that number enters the
    drain queue.
    """
    def inst(ndm, dm0, step, nf, blocks, period=0, restart=0, fault=0, load=0, stale=0, queued=0):
        return {"ndm": ndm, "dm0": dm0, "step": step, "nf": nf, "blocks": blocks,
                "period": period, "restart": restart, "fault": fault, "load": load, "stale": stale,
                "queued": queued}

    if seed == 1:
        return 256, False, {0: inst(65, int(rng.integers(0, 20000)), int(rng.integers(1, 2049)), 8, 3)}
    if seed == 2:
        return 256, False, {
            0: inst(14, 0, 2048, 16, 3, period=40),
            1: inst(130, 1000, 512, 16, 2, period=120),
            3: inst(1, 1048320, 0, 16, 3, period=60),
        }
    if seed == 3:
        return 768, True, {
            0: inst(14, int(rng.integers(0, 5000)), 2048, 16, 2, restart=2),
            2: inst(65, 300, 256, 16, 2),
        }
    if seed == 4:
        return 256, False, {0: inst(1, 1048320, 0, 16, 6)}
    if seed == 5:
        return 256, True, {
            1: inst(65, 2000, 1024, 8, 3, fault=2),
            2: inst(14, 100, 2048, 16, 3),
        }
    if seed in (8, 29):
        return 768, False, {
            0: inst(14, 3000, 2048, 16, 2),
            3: inst(65, 100, 512, 16, 2),
        }
    if seed == 11:
        return 768, False, {
            0: inst(14, 500, 1024, 16, 3),
            2: inst(30, 900, 512, 8, 3, fault=-2),
        }
    if seed == 12:
        return 2048, True, {1: inst(14, 200000, 2048, 16, 2)}
    if seed == 13:
        return 256, False, {3: inst(1, 1048320, 0, 16, 64)}
    if seed == 14:
        # Last trial at the largest bottom delay, with table entries of 65,535
        return 256, True, {
            0: inst(65, DM_TOP - 64 * 2048, 2048, 8, 3),
            1: inst(1, DM_TOP, 0, 16, 4, period=30),
            2: inst(14, DM_TOP - 13 * 1024, 1024, 16, 3, period=60),
        }
    if seed == 15:
        # Restart during the drain of the second job, with later jobs queued
        return 256, False, {
            0: inst(130, 500, 512, 16, 3, restart=-2),
            2: inst(65, 3000, 256, 16, 2),
        }
    if seed == 16:
        # Read error on the second job while the first still drains
        return 256, False, {
            1: inst(130, 500, 512, 16, 3, fault=2, stale=1),
            3: inst(14, 800, 1024, 16, 4),
        }
    if seed == 17:
        # Restart in the clock a finished job joins the drain queue
        return 256, False, {
            0: inst(130, 700, 512, 16, 3, queued=2),
            2: inst(65, 2500, 256, 16, 2),
        }
    if seed == 18:
        # The same with the drain still busy on the job before
        return 256, False, {0: inst(130, 700, 512, 16, 2, queued=2, stale=1)}
    if seed == 19:
        # Fetch-heavy with four channel blocks a job, whose rows are not contiguous,
        # and a random delay table so that every block spans the full delay
        return 2048, True, {2: inst(1, 1048320, 0, 16, 4)}
    if seed == 22:
        # Two channel blocks a job on instance 0, so a job's second block
        # reads the table after the swap, and restarts spread over the hold
        return 256, True, {
            0: inst(1, 3000, 0, 4, 8, load=8388608),
            2: inst(1, 1000, 256, 8, 4),
            3: inst(14, 2000, 512, 16, 2, period=40),
        }
    if seed == 23:
        # Swap while instance 2 reads the delays of its third job, whose jobs
        # are short enough to start and drain more old-stream blocks in the
        # hold, with instance 1 restarted at once and so on the new bank
        return 256, True, {
            1: inst(1, 20000, 0, 8, 6),
            2: inst(1, 3000, 0, 8, 10, load=8388608),
        }
    if seed == 24:
        # Restart while the old stream's ring count covers two blocks and the
        # new stream's ring fills slowly, with the count restarting late
        return 256, False, {0: inst(14, 0, 2048, 16, 2, period=40, restart=2)}
    if seed == 25:
        # One-trial jobs of one instance between the fetch-heavy jobs of another,
        # over many blocks, so the window of each heavy job loads behind 64
        # clocks. At full loads the grants mostly alternate.
        return 256, True, {
            0: inst(65, DM_TOP - 64 * 2048, 2048, 8, 8, load=LOAD_MAX),
            1: inst(1, DM_TOP, 0, 16, 16, load=LOAD_MAX),
        }
    if seed == 26:
        # The most that a job's first window can cost beyond the job before it:
        # 19 trials, whose compute and fetch are both near 2,457 clocks, each
        # behind a one-trial job of 16 channels that computes for 64. The
        # one-trial ring gains a block every 4,864 clocks, about the time of
        # one job of each, so the grants alternate.
        return 256, True, {
            0: inst(19, DM_TOP - 18 * 2048, 2048, 8, 16, load=LOAD_MAX),
            1: inst(1, 0, 0, 16, 16, period=19, load=LOAD_MAX),
        }
    if seed == 27:
        # One-trial blocks of 32 channels with a short window, one after the
        # other, which the memory latency holds back
        return 256, False, {0: inst(1, 0, 0, 8, 40)}
    if seed == 28:
        # The same with 16-channel blocks
        return 256, False, {0: inst(1, 0, 0, 16, 40)}
    if seed in GRID_SWITCH:
        # A new grid, with smaller delays, becomes active at a block's first grant
        return 256, False, {
            0: inst(130, 500, 512, 16, 3),
            2: inst(65, 2500, 256, 16, 2),
        }
    if seed == 10:
        # A long job lets a high-load instance bank credit while another waits
        return 256, False, {
            0: inst(64, 0, 2048, 16, 2, load=5033164),
            1: inst(14, 1000, 1024, 16, 6, load=8388608),
            2: inst(14, 0, 256, 16, 4, load=1677721),
        }
    if seed == 9:
        return 256, False, {
            0: inst(65, 4000, 600, 16, 3, period=80),
            1: inst(30, 20000, 1500, 16, 6, period=40),
            2: inst(14, 0, 2048, 16, 12, period=20),
            3: inst(1, 250000, 0, 16, 20, period=10),
        }
    if seed == 6:
        return 256, False, {
            0: inst(14, 0, 2048, 16, 4),
            1: inst(1, 600000, 0, 16, 4),
            2: inst(65, 5000, 700, 16, 3),
            3: inst(30, 20000, 1500, 16, 4),
        }
    # Further seeds draw small random mixes
    mode = int(rng.choice([256, 768]))
    instances = {}
    for index in rng.choice(NUM_INST, size=int(rng.integers(1, 4)), replace=False):
        ndm = int(rng.choice([1, 14, 65, 130]))
        step = int(rng.integers(0, 2049))
        dm0 = int(rng.integers(0, max(1, 4095 * 256 - (ndm - 1) * step)))
        instances[int(index)] = inst(ndm, dm0, step, 16, 2, period=int(rng.choice([0, 200])))
    return mode, bool(rng.integers(0, 2)), instances


def delay_table(channels, random_table, rng, full_scale=()):
    table = np.zeros(MAX_CHANNELS, dtype=np.int64)
    if random_table:
        table[:channels] = rng.integers(0, 65536, size=channels)
        table[list(full_scale)] = 65535
    else:
        freq = 1.2 + 0.4 * (np.arange(channels) + 0.5) / channels
        u = (freq**-2 - 1.6**-2) / (1.2**-2 - 1.6**-2)
        table[:channels] = np.clip(np.rint(u * 65535), 0, 65535)
    return table


def sk_flags(rng, channels):
    """SK window code and flags of one instance, indexed by window mod 64 and channel."""
    if rng.random() < 0.3:
        return 0, np.zeros((SK_WINDOWS, channels), dtype=bool)
    code = int(rng.integers(0, 3))
    flags = rng.random((SK_WINDOWS, channels)) < SK_FLAG_SHARE
    # Flag one channel in each of the first windows, so the first blocks always meet a flag
    flags[np.arange(4), rng.integers(0, channels, size=4)] = True
    return code, flags


def sk_words(flags):
    """Lookup words of one instance, 32 channels each, window by window."""
    words = np.zeros((SK_WINDOWS, SK_WORDS), dtype=np.int64)
    for channel in range(flags.shape[1]):
        words[:, channel // SK_WORD_CHANNELS] |= flags[:, channel].astype(np.int64) << (
            channel % SK_WORD_CHANNELS)
    return words


def ring_beats(samples):
    """Ring beats of one instance: tile row r, group q holds channels 4q..4q+3."""
    channels = samples.shape[0]
    tiles = samples.reshape(channels // 4, 4, RING_SAMPLES // 16, 16)
    beats = tiles.transpose(2, 0, 1, 3).reshape(-1, 64)
    return beats.astype(np.uint8)


def main():
    outdir = Path(sys.argv[1])
    seed = int(sys.argv[2])
    outdir.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(1000 + seed)
    mode, random_table, instances = scenario(seed, rng)
    # Full-scale entries at the first, a middle and the last channel of each N_f
    full_scale = set()
    if seed == 14:
        for inst in instances.values():
            channels = mode // inst["nf"]
            full_scale.update(c * inst["nf"] + inst["nf"] // 2 for c in (0, channels // 3, channels - 1))
    table = delay_table(mode, random_table, rng, sorted(full_scale))
    # The new stream's table, and the one written into the old bank after the swap
    swap = BANK_SWAP.get(seed)
    new_table = delay_table(mode, True, np.random.default_rng(5000 + seed)) if swap else table
    late_table = delay_table(mode, True, np.random.default_rng(6000 + seed)) if swap else table

    reset_grant, reset_clocks = RESET.get(seed, (0, 0))
    lines = [f"{MODES[mode]} 100 80 {DRAIN_PERCENT.get(seed, 70)} {reset_grant} {reset_clocks}"]
    hex_lines = []
    rings = {}
    # A separate generator keeps the other draws of each seed as they were
    sk_rng = np.random.default_rng(7000 + seed)
    sk_lines = []
    for index in range(NUM_INST):
        if index not in instances:
            lines.append("0 1 0 0 1 0 0 0 0 0 0 0 0 0")
            sk_lines += ["00000000"] * (SK_WINDOWS * SK_WORDS)
            continue
        inst = instances[index]
        channels = mode // inst["nf"]
        inst["channels"] = channels
        inst["dmax"] = delay_max(inst)
        inst["load"] = inst["load"] or engine_load(inst, channels, mode)
        bottom = inst["dm0"] + np.arange(inst["ndm"], dtype=np.int64) * inst["step"]
        fraction = np.maximum(table, new_table)[np.arange(channels) * inst["nf"] + inst["nf"] // 2]
        inst["delay_exact"] = int(((bottom.max() * fraction.max()) + (1 << 23)) >> 24)
        inst["sk_code"], flags = sk_flags(sk_rng, channels)
        np.save(outdir / f"sk{index}.npy", flags)
        sk_lines += [f"{word:08x}" for word in sk_words(flags).reshape(-1)]
        lines.append(" ".join(str(value) for value in (
            1, inst["ndm"], inst["dm0"], inst["step"], inst["nf"], inst["blocks"], inst["dmax"],
            inst["load"], inst["period"], inst["restart"], inst["fault"], inst["delay_exact"],
            inst["queued"], inst["sk_code"])))
        samples = rng.integers(-128, 128, size=(channels, RING_SAMPLES), dtype=np.int64)
        rings[index] = samples
        np.save(outdir / f"ring{index}.npy", samples.astype(np.int8))
        hex_lines.append(f"@{index * 16384:x}")
        for beat in ring_beats(samples.astype(np.int8).view(np.uint8)):
            hex_lines.append(bytes(beat[::-1]).hex())
        print(f"gen: instance {index}: C {channels}, N_DM {inst['ndm']}, DM0 {inst['dm0']}, "
              f"step {inst['step']}, D_max {inst['dmax']} (largest delay {inst['delay_exact']}), "
              f"load {inst['load']}, SK window {256 << inst['sk_code']}, "
              f"{int(flags.sum())} of {flags.size} window channels flagged")

    (outdir / "config.txt").write_text("\n".join(lines) + "\n")
    switch = None
    if seed in GRID_SWITCH:
        index, block, offset, dm0, step = GRID_SWITCH[seed]
        switch = {"inst": index, "block": block, "offset": offset, "dm0": dm0, "step": step}
        (outdir / "switch.txt").write_text(f"{index} {block} {offset} {dm0} {step}\n")
        print(f"gen: instance {index} changes to DM0 {dm0}, step {step} at clock {offset} "
              f"from the first grant of block {block}")
    bank_swap = None
    if swap:
        index, job, offset, lags, want = swap
        bank_swap = {"inst": index, "job": job, "offset": offset, "want": want,
                     "lags": {str(i): lags[i] for i in instances}}
        (outdir / "swap.txt").write_text(
            f"{index} {job} {offset} " + " ".join(str(lags[i] if i in instances else 0)
                                                  for i in range(NUM_INST)) + "\n")
        (outdir / "delay_new.hex").write_text("\n".join(f"{value:04x}" for value in new_table) + "\n")
        (outdir / "delay_late.hex").write_text("\n".join(f"{value:04x}" for value in late_table) + "\n")
        np.save(outdir / "delay_new.npy", new_table)
        print(f"gen: delay bank swaps {offset} clocks after instance {index} takes its job {job}, "
              f"restarts " + ", ".join(f"{i} at +{lags[i]}" for i in sorted(instances)))
    if reset_grant:
        print(f"gen: engine reset of {reset_clocks} clocks, 50 clocks after grant {reset_grant}")
    if seed in RING_LAG:
        (outdir / "ring_lag.txt").write_text(f"{RING_LAG[seed]}\n")
        print(f"gen: ring counts restart {RING_LAG[seed]} clocks after each restart")
    (outdir / "delay.hex").write_text("\n".join(f"{value:04x}" for value in table) + "\n")
    (outdir / "ring.hex").write_text("\n".join(hex_lines) + "\n")
    (outdir / "sk.hex").write_text("\n".join(sk_lines) + "\n")
    np.save(outdir / "delay.npy", table)
    (outdir / "scenario.json").write_text(json.dumps({"mode": mode, "instances": instances,
                                                      "reset_grant": reset_grant,
                                                      "switch": switch,
                                                      "bank_swap": bank_swap,
                                                      "rate_check": seed in RATE_SEEDS}))
    print(f"gen: seed {seed}, M {mode}, {len(instances)} instances")


if __name__ == "__main__":
    main()
