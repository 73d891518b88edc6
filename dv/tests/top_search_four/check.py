#!/usr/bin/env python3
"""Search test of four instances: each candidate list against the integer model."""

import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "top_search_pulse"))
sys.path.insert(0, HERE)

import gen  # noqa: E402
import search_stim as ss  # noqa: E402
from search_stim import io, search  # noqa: E402


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    verdict = io.Verdict("top_search_four")
    insts, config, table, pulses, frames = gen.stimulus(seed)
    regs = io.read_regs(outdir)
    model, _ = ss.model_frames(seed, config, table, pulses, frames)

    for index, inst in enumerate(insts):
        cfg = inst.cfg
        start = regs.get(f"inst{index}_START_FRAME")
        if start is None:
            verdict.check(False, f"instance {index}: START_FRAME not read")
            continue
        blocks = ss.expected_blocks(frames, cfg, start)
        count = regs.get(f"inst{index}_BLOCK_COUNT")
        state = regs.get(f"inst{index}_STATE", 0)
        verdict.info(f"instance {index}: N_t {cfg.nt}, N_f {cfg.nf}, N_DM {cfg.ndm}, "
                     f"threshold {cfg.snr_thresh / 256:.2f}, F0 {start}")
        verdict.check(state & ss.STATE_MASK == ss.STATE_RUNNING,
                      f"instance {index}: running (STATE {state:#x})")
        verdict.check(count == blocks, f"instance {index}: BLOCK_COUNT {count}, expected {blocks}")
        verdict.check(regs.get(f"inst{index}_LOAD") == search.load(cfg),
                      f"instance {index}: LOAD {regs.get(f'inst{index}_LOAD')}, "
                      f"model {search.load(cfg)}")
        _, _, result, _ = ss.model_search(model, start, cfg, table, integer=True, blocks=blocks)
        found, _ = ss.parse_candidates(regs, index, search.QUEUE_DEPTH)
        found = [item for item in found if any(item.words)]
        verdict.info(f"instance {index}: {len(found)} design and {len(result.queued)} model "
                     f"candidates")
        ss.match_sets(verdict, f"instance {index}", found, result.queued,
                      cfg.snr_thresh / (1 << search.SNR_FRAC_BITS))
        value = regs.get(f"inst{index}_QUEUE_DROP_COUNT")
        verdict.check(value == 0, f"instance {index}: QUEUE_DROP_COUNT {value}")
        value = regs.get(f"inst{index}_EXCISED_COUNT")
        excised = ss.model_excised(model, start, cfg)
        verdict.check(value == excised, f"instance {index}: EXCISED_COUNT {value}, model {excised}")
    verdict.finish()


if __name__ == "__main__":
    main()
