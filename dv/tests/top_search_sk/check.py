#!/usr/bin/env python3
"""SK test: flagged windows, zero-DM candidates and a pulse hidden by its flagged window."""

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
    verdict = io.Verdict("top_search_sk")
    inst, config, table, pulses, frames = gen.stimulus()
    cfg = inst.cfg
    regs = io.read_regs(outdir)

    # Stream start and block count
    start = regs.get(f"inst{gen.INDEX}_START_FRAME")
    verdict.check(start == 0, f"START_FRAME {start}, the first frame after the startup mode change")
    if start != 0:
        verdict.finish()
    blocks = ss.expected_blocks(frames, cfg, start)
    state = regs.get(f"inst{gen.INDEX}_STATE", 0)
    verdict.check(state & ss.STATE_MASK == ss.STATE_RUNNING, f"instance running (STATE {state:#x})")
    value = regs.get(f"inst{gen.INDEX}_BLOCK_COUNT")
    verdict.check(value == blocks, f"BLOCK_COUNT {value}, expected {blocks}")

    # Flagged channel windows
    model, _ = gen.model_frames(seed, config, table, pulses, frames)
    sk = ss.sk_result(model, start, cfg)
    flagged = [int(count) for count in sk.flags.sum(axis=1)]
    verdict.info(f"model flags per window {flagged}")
    value = regs.get(f"inst{gen.INDEX}_SK_FLAG_COUNT")
    verdict.check(value == sk.flag_count, f"SK_FLAG_COUNT {value}, model {sk.flag_count}")
    verdict.check(flagged[gen.BURST_WINDOW] == cfg.channels(gen.M),
                  f"the burst flags every channel of window {gen.BURST_WINDOW} in the model "
                  f"({flagged[gen.BURST_WINDOW]})")
    tones = [channel // cfg.nf for channel in gen.TONE_CHANNELS]
    verdict.check(bool(sk.flags[:, tones].all()) and float(sk.estimate[:, tones].max()) < 0.5,
                  f"the tones flag instance channels {tones} low in every window of the model")

    # Candidates against the integer model with SK and zero-DM
    _, _, result, _ = ss.model_search(model, start, cfg, table, integer=True, blocks=blocks)
    found, _ = ss.parse_candidates(regs, gen.INDEX, search.QUEUE_DEPTH)
    found = [item for item in found if any(item.words)]
    for item in found:
        verdict.info(f"design candidate {ss.describe(item)}")
    ss.match_sets(verdict, "candidates", found, result.queued, cfg.snr_thresh / (1 << search.SNR_FRAC_BITS))

    # Find the pulse outside the burst, and not the one inside it
    unflagged = search.SearchConfig(**{**vars(cfg), "sk_enable": False})
    _, _, bare, _ = ss.model_search(model, start, unflagged, table, integer=True, blocks=blocks)
    for number, pulse in enumerate(pulses):
        sample = ss.pulse_sample(pulse, cfg, start)
        trial = ss.pulse_trial(pulse, cfg)
        near = [item for item in found if abs(item.sample - sample) <= pulse.width + cfg.time_tol]
        without = [item for item in bare.queued if abs(item.sample - sample) <= pulse.width + cfg.time_tol]
        inside = sample // cfg.nsk == gen.BURST_WINDOW
        verdict.info(f"pulse {number}: t {sample}, trial {trial:.2f}, window {sample // cfg.nsk}, "
                     f"{len(without)} model candidates without SK")
        if inside:
            verdict.check(bool(without), f"pulse {number}: found by the model without SK, so that its "
                          f"loss shows the flags")
            verdict.check(not near, f"pulse {number}: inside the flagged window and not found "
                          f"({[ss.describe(item) for item in near]})")
        else:
            best = max(near, key=lambda item: item.snr) if near else None
            verdict.check(best is not None and abs(best.dm - trial) <= 1,
                          f"pulse {number}: outside the burst and found within one trial "
                          f"({ss.describe(best) if best else 'no candidate'})")

    verdict.check(regs.get(f"inst{gen.INDEX}_QUEUE_DROP_COUNT") == 0, "no queue drops")
    excised = ss.model_excised(model, start, cfg)
    value = regs.get(f"inst{gen.INDEX}_EXCISED_COUNT")
    verdict.check(value == excised, f"EXCISED_COUNT {value}, model {excised}")
    verdict.finish()


if __name__ == "__main__":
    main()
