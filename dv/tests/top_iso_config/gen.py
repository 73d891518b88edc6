#!/usr/bin/env python3
"""Configuration isolation test: one instance changed three times in mid-stream."""

import os
import sys
from dataclasses import dataclass, replace

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "top_search_pulse"))

import iso_stim as iso  # noqa: E402
import search_stim as ss  # noqa: E402
from search_stim import io, search  # noqa: E402

FRAMES = 2880
SNR = 16.0
CHANGED = 3
WATCH_TAIL = 15000
FETCH_CLOCKS = 200000
JOB_GAP = 4000
OLD_END_CLOCKS = 30000
PASSES = ("reference", "changed")

COMMON = dict(nsk=256, norm_log2=5, dump_thresh=0xFFFF, box_shift=0, time_tol=8, warmup=1)
FIRST = search.SearchConfig(ndm=20, dm0=0, dm_step=256, nt=1, nf=8, snr_thresh=6 << 8, dm_tol=3,
                            width_tol=3, block_quota=16, **COMMON)


@dataclass
class Change:
    """A commit of the changed instance, landed after the engine has started ``block``."""

    block: int
    cfg: search.SearchConfig
    what: str


# The DM grid first, then the boxcar and sifter settings, then integration and decimation,
# which restart the stream. The restarted grid has no delay, so that its second block is
# ready after 512 samples rather than 768 and the test stays near 400,000 clocks.
GRID = replace(FIRST, ndm=24, dm_step=320)
RULES = replace(GRID, snr_thresh=0xFF00, box_shift=1, dm_tol=1, time_tol=4, block_quota=4)
RESTART = replace(RULES, nt=2, nf=4, ndm=4, dm_step=0, snr_thresh=6 << 8, box_shift=0,
                  dm_tol=3, time_tol=8, block_quota=16)
CHANGES = [
    Change(1, GRID, "DM grid"),
    Change(3, RULES, "threshold, boxcar shift and sifter settings"),
    Change(4, RESTART, "integration and channel decimation"),
]


def instances(changed_cfg=FIRST):
    configs = [
        search.SearchConfig(ndm=8, dm0=0, dm_step=768, nt=1, nf=2, snr_thresh=7 << 8,
                            dm_tol=3, width_tol=2, block_quota=16, **COMMON),
        search.SearchConfig(ndm=8, dm0=256, dm_step=512, nt=2, nf=1, snr_thresh=(13 << 8) // 2,
                            dm_tol=2, width_tol=1, block_quota=8, **COMMON),
        search.SearchConfig(ndm=12, dm0=1024, dm_step=512, nt=1, nf=4, snr_thresh=(15 << 8) // 2,
                            dm_tol=4, width_tol=2, block_quota=12, **COMMON),
        changed_cfg,
    ]
    return [ss.Instance(cfg, ss.window_of(index)) for index, cfg in enumerate(configs)]


def pulses(seed):
    """Pulses in blocks 1, 3 and 4 of the first stream and in the restarted stream."""
    shift = 2 * ((seed * 5) % 12)
    return [ss.Pulse(frame=frame + shift, delay=16.0, width=8, snr=SNR)
            for frame in (400, 900, 1150, 1700, 2450, 2650)]


def stimulus(seed):
    return ss.channel_config(), ss.delay_table(), pulses(seed), FRAMES


def grid_before(block):
    """Configuration of the changed instance's block ``block`` in the changed pass.

    Integration and decimation stay those of the first stream, because they change only
    with the restart.
    """
    cfg = FIRST
    for change in CHANGES:
        if change.block < block:
            cfg = change.cfg
    return replace(cfg, nt=FIRST.nt, nf=FIRST.nf)


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    config, table, chosen, frames = stimulus(seed)
    model, beats = ss.model_frames(seed, config, table, chosen, frames)
    io.write_beats(os.path.join(outdir, "beats.txt"), beats)
    for change in CHANGES:
        loads = [search.load(inst.cfg) for inst in instances(change.cfg)]
        assert sum(loads) <= search.LOAD_LIMIT, "load sum over the limit"
    print(f"gen: {len(beats)} beats, {len(model)} frames", flush=True)

    script = io.Script()
    for name in PASSES:
        script.log(f"{name} pass")
        if name != PASSES[0]:
            script.add("reset", 64)
        script.add("mark", name)
        script.add("mem_latency", 100, 100, 8)
        script.add("axil_timing", 0, 100)
        iso.configure(script, instances(), config, table, irq_enable=iso.IRQ_CAND)
        script.add("cand_watch", "f", 0)

        # Count the changed instance's jobs by their window fetches, one group per block
        base = ss.window_of(CHANGED)
        script.add("group_watch", iso.ID_FETCH, f"{base:x}", f"{base + ss.WINDOW_SIZE - 1:x}",
                   JOB_GAP)
        script.add("adc", "beats.txt")
        for number, change in enumerate(CHANGES):
            script.add("wait_groups", change.block + 1, FETCH_CLOCKS)
            script.add("mark", f"{name}_change{number}")
            script.read(ss.inst_reg(CHANGED, ss.START_FRAME), f"{name}_change{number}_START_FRAME")
            cfg = change.cfg if name == "changed" else FIRST
            inst = ss.Instance(cfg, ss.window_of(CHANGED))
            script.log(f"{name}: {change.what} after the engine started block {change.block}")
            for offset, value in ss.register_values(inst):
                script.write(ss.inst_reg(CHANGED, offset), value)
            ss.commit(script, CHANGED, ss.COMMIT_OK, ss.STATE_RUNNING)
            script.read(ss.inst_reg(CHANGED, ss.BLOCK_COUNT), f"{name}_change{number}_BLOCK_COUNT")

        # Blocks of the first stream, counted once its last started job has ended
        script.add("cand_watch", "f", OLD_END_CLOCKS)
        script.read(ss.inst_reg(CHANGED, ss.BLOCK_COUNT), f"{name}_old_BLOCK_COUNT")
        script.read(ss.inst_reg(CHANGED, ss.START_FRAME), f"{name}_old_START_FRAME")
        script.add("wait_adc")
        script.add("cand_watch", "f", WATCH_TAIL)
        for index in range(4):
            iso.read_counters(script, index, name)
        iso.read_globals(script, name + "_")
    script.add("stats")
    script.save(outdir)


if __name__ == "__main__":
    main()
