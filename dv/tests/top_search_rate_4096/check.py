#!/usr/bin/env python3
"""Full-rate test at M = 4,096: no dropped sample, every block searched at the block rate."""

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "top_search_pulse"))
sys.path.insert(0, HERE)

import gen  # noqa: E402
import search_stim as ss  # noqa: E402
from search_stim import io, search  # noqa: E402

# Blocks a searched count may trail the ready count by, at a checkpoint
MAX_LAG = 2
IRQ_FRAME_DROP = 1 << 3
IRQ_RING_FAULT = 1 << 4
IRQ_RING_DROP = 1 << 7


def ready_blocks(frames, cfg):
    """Blocks ready once ``frames`` frames of the stream have been detected."""
    samples = frames // cfg.nt
    return max((samples - search.BLOCK - search.delay_max(cfg)) // search.BLOCK + 1, 0)


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    verdict = io.Verdict("top_search_rate_4096")
    insts, config, table, frames = gen.stimulus()
    regs = io.read_regs(outdir)
    beats = gen.total_beats(frames)

    # No sample dropped anywhere
    verdict.check(regs.get("RING_DROP_COUNT") == 0, f"RING_DROP_COUNT {regs.get('RING_DROP_COUNT')}")
    verdict.check(regs.get("FRAME_DROP_COUNT") == 0, f"FRAME_DROP_COUNT {regs.get('FRAME_DROP_COUNT')}")
    status = regs.get("RING_STATUS", 0)
    verdict.check(status & 0x7 == 0x1, f"ring running without fault (RING_STATUS {status:#x})")
    irq = regs.get("IRQ_STATUS", 0)
    verdict.check(irq & (IRQ_FRAME_DROP | IRQ_RING_FAULT | IRQ_RING_DROP) == 0,
                  f"no drop or ring fault interrupt (IRQ_STATUS {irq:#x})")
    verdict.check(regs.get("FRAME_COUNT") == frames, f"FRAME_COUNT {regs.get('FRAME_COUNT')}, expected {frames}")
    verdict.check(regs.get("chan_frames") == frames, f"{regs.get('chan_frames')} frames received on the "
                  f"channel stream")

    # Every block searched, in time, with no overrun
    points = gen.checkpoint_beats(beats)
    for index, inst in enumerate(insts):
        cfg = inst.cfg
        prefix = f"inst{index}_"
        state = regs.get(prefix + "STATE", 0)
        verdict.check(state & (ss.STATE_MASK | ss.FAULT_MASK) == ss.STATE_RUNNING,
                      f"instance {index}: running with no fault (STATE {state:#x})")
        start = regs.get(prefix + "START_FRAME", 0)
        blocks = ss.expected_blocks(frames, cfg, start)
        count = regs.get(prefix + "BLOCK_COUNT")
        verdict.check(count == blocks, f"instance {index}: BLOCK_COUNT {count}, expected {blocks} from "
                      f"START_FRAME {start}")
        for point, beat in enumerate(points):
            count = regs.get(f"point{point}_inst{index}")
            least = ready_blocks(gen.frames_at(beat) - start, cfg) - MAX_LAG
            most = ready_blocks(gen.frames_at(beat + gen.READ_CLOCKS) - start, cfg)
            verdict.check(count is not None and max(least, 0) <= count <= most,
                          f"instance {index} at beat {beat}: BLOCK_COUNT {count}, expected "
                          f"{max(least, 0)} to {most}")

    # Dumps of the dumping instance
    prefix = f"inst{gen.DUMP_INDEX}_"
    dumps = regs.get(prefix + "DUMP_COUNT", 0)
    verdict.check(dumps > 0, f"instance {gen.DUMP_INDEX}: {dumps} segments dumped, "
                  f"{regs.get('dump_beats')} dump beats, {regs.get(prefix + 'TRIG_REFUSED_COUNT')} "
                  f"trigger requests refused")

    # Engine busy fraction between the first and the last checkpoint
    first = regs.get("point0_clock")
    last = regs.get(f"point{len(points) - 1}_clock")
    if first is None or last is None or last <= first:
        verdict.check(False, f"checkpoint clocks read ({first}, {last})")
        verdict.finish()
    work = 0.0
    searched = []
    for index, inst in enumerate(insts):
        done = regs.get(f"point{len(points) - 1}_inst{index}", 0) - regs.get(f"point0_inst{index}", 0)
        searched.append(done)
        work += done * gen.block_clocks(inst.cfg)
    verdict.check(min(searched) >= 4, f"at least four blocks of every instance searched between the "
                  f"first and the last checkpoint ({searched})")
    load = sum(search.load(inst.cfg) for inst in insts) / search.ENGINE_LOAD
    verdict.info(f"engine busy {100.0 * work / (last - first):.1f}% of {last - first} clocks from the "
                 f"blocks searched and their charged work, admitted load {100.0 * load:.1f}%")

    # Memory traffic over the run
    clocks = regs.get("end_clock")
    written = regs.get("mem_bytes_written")
    read = regs.get("mem_bytes_read")
    if None in (clocks, written, read):
        verdict.check(False, "memory statistics read")
        verdict.finish()
    verdict.info(f"memory writes: {written} bytes in {regs.get('mem_write_bursts')} bursts, "
                 f"{written / search.BEAT_BYTES / clocks:.3f} beats a clock over {clocks} clocks, "
                 f"peak {regs.get('mem_writes_peak')} outstanding")
    verdict.info(f"memory reads: {read} bytes in {regs.get('mem_read_bursts')} bursts, "
                 f"{read / search.BEAT_BYTES / clocks:.3f} beats a clock, peak "
                 f"{regs.get('mem_reads_peak')} outstanding")
    verdict.info(f"ring writes (ID 0): {regs.get('mem_write_bursts_id0')} bursts, peak "
                 f"{regs.get('mem_writes_peak_id0')} outstanding, other writes peak "
                 f"{regs.get('mem_writes_peak_except_id0')} outstanding")
    verdict.check(regs.get("mem_writes_peak", 99) <= 8 and regs.get("mem_reads_peak", 99) <= 16,
                  "outstanding transactions within 8 writes and 16 reads")
    verdict.finish()


if __name__ == "__main__":
    main()
