#!/usr/bin/env python3
"""Search rate test: no dropped sample and blocks searched at the block rate."""

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "top_search_pulse"))
sys.path.insert(0, HERE)

import gen  # noqa: E402
import search_stim as ss  # noqa: E402
from search_stim import io  # noqa: E402

# Blocks a searched count may trail the ready count by, at a checkpoint
MAX_LAG = 2
IRQ_FRAME_DROP = 1 << 3
IRQ_RING_FAULT = 1 << 4
IRQ_RING_DROP = 1 << 7


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    verdict = io.Verdict("top_search_rate")
    insts, config, table, pulses, frames = gen.stimulus(seed)
    regs = io.read_regs(outdir)
    beats = ss.samples_for_frames(frames) // 3

    # No sample dropped anywhere
    drops = regs.get("RING_DROP_COUNT")
    verdict.check(drops == 0, f"RING_DROP_COUNT {drops}")
    verdict.check(regs.get("FRAME_DROP_COUNT") == 0,
                  f"FRAME_DROP_COUNT {regs.get('FRAME_DROP_COUNT')}")
    status = regs.get("RING_STATUS", 0)
    verdict.check(status & 0x7 == 0x1, f"ring running without fault (RING_STATUS {status:#x})")
    irq = regs.get("IRQ_STATUS", 0)
    verdict.check(irq & (IRQ_FRAME_DROP | IRQ_RING_FAULT | IRQ_RING_DROP) == 0,
                  f"no drop or ring fault interrupt (IRQ_STATUS {irq:#x})")
    verdict.check(regs.get("FRAME_COUNT") == frames, f"FRAME_COUNT {regs.get('FRAME_COUNT')}, "
                  f"expected {frames}")
    verdict.check(regs.get("chan_frames") == frames,
                  f"{regs.get('chan_frames')} frames received on the channel stream")

    for index, inst in enumerate(insts):
        cfg = inst.cfg
        prefix = f"inst{index}_"
        state = regs.get(prefix + "STATE", 0)
        verdict.check(state & (ss.STATE_MASK | ss.FAULT_MASK) == ss.STATE_RUNNING,
                      f"instance {index}: running with no fault (STATE {state:#x})")
        start = regs.get(prefix + "START_FRAME", 0)
        blocks = ss.expected_blocks(frames, cfg, start)
        verdict.check(regs.get(prefix + "BLOCK_COUNT") == blocks,
                      f"instance {index}: BLOCK_COUNT {regs.get(prefix + 'BLOCK_COUNT')}, "
                      f"expected {blocks}")

        # Block rate while the input runs
        for point, beat in enumerate(gen.checkpoint_beats(beats)):
            count = regs.get(f"point{point}_inst{index}")
            least = gen.ready_blocks(gen.frames_at(beat) - start, cfg, True) - MAX_LAG
            most = gen.ready_blocks(gen.frames_at(beat + gen.READ_CLOCKS) - start, cfg, False)
            verdict.check(count is not None and max(least, 0) <= count <= most,
                          f"instance {index} at beat {beat}: BLOCK_COUNT {count}, "
                          f"expected {max(least, 0)} to {most}")
    verdict.finish()


if __name__ == "__main__":
    main()
