#!/usr/bin/env python3
"""Mode change in flight: old blocks, stale rows, records and the new stream."""

import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "top_search_pulse"))
sys.path.insert(0, HERE)

import gen  # noqa: E402
import iso_stim as iso  # noqa: E402
import search_stim as ss  # noqa: E402
from search_stim import channelizer, io, search  # noqa: E402
from cor_model import checker  # noqa: E402
from cor_model.fixed import saturate  # noqa: E402

# The detector's squarers lie within one LSB of the nominal power, which moves a
# normalized sample by one code and, through the running statistics, rarely by two. The
# check allows that once the normalizer has settled over four time constants. The search
# below reads the ring itself, so these differences do not reach its expected values.
SAMPLE_TOLERANCE = 2
RARE_FRACTION = 1e-4
SETTLED_TILES = 4

# The S/N scaling is not bit-exact, but with the dedispersed sums taken exactly from the
# ring only the reciprocal square root table and the width constant differ from the model
SNR_TOLERANCE = 0.02

# F0 is the first frame start after the old stream's last sample has left the detector,
# C/4 + 5 clocks after the last old-mode frame, so at most this many new frames late
F0_FRAMES = (gen.OLD_M // 4 + 6) // (gen.NEW_M // 4) + 2

# The restart follows the epoch within C/4 + 6 clocks, with the register poll's delay
RESTART_CLOCKS = gen.OLD_M // 4 + 6 + 64

RECORD_BEATS = search.RECORD_BYTES // search.BEAT_BYTES
HISTORY_VALUES = 128


def ring_samples(memory, base, channels, count):
    """Samples s_c(t) for t below count read from a ring dump, with the whole tiles present."""
    tiles = count // search.TILE
    out = np.zeros((tiles * search.TILE, channels), dtype=np.int64)
    present = np.zeros(tiles, dtype=bool)
    tile_bytes = 16 * channels
    for tile in range(tiles):
        start = base + tile_bytes * tile
        chunk = [memory.get(start + offset) for offset in range(0, tile_bytes, search.BEAT_BYTES)]
        if any(beat is None for beat in chunk):
            continue
        present[tile] = True
        raw = np.frombuffer(b"".join(chunk), dtype=np.int8).astype(np.int64)

        # Beat q holds channels 4q to 4q + 3, 16 samples each
        values = raw.reshape(channels // 4, 4, search.TILE)
        out[search.TILE * tile:search.TILE * (tile + 1)] = values.reshape(channels, search.TILE).T
    return out, present


def ready_blocks(cfg, tiles_written):
    """Blocks whose samples through 256 b + 255 + D_max lie in whole written tiles."""
    count = 0
    while (search.block_ready_sample(cfg, count) // search.TILE) < tiles_written:
        count += 1
    return count


def search_blocks(out, cfg, table, count):
    """Events and the record image of every trial after each block."""
    delay = search.delays(cfg, table)
    state = search.boxcar_state(cfg.ndm, integer=True)
    events = []
    records = []
    shift = cfg.box_shift
    for block in range(count):
        series = search.dedisperse(out, delay, block).astype(np.int64)
        mean = state.mean.copy()
        block_events, _, _ = search.boxcar_block(series, block, cfg, state, integer=True)
        scaled = saturate(((series << 8) - mean[:, None] + (1 << (shift + 7))) >> (shift + 8), search.BOX_W)[0]
        records.append([(tuple(int(v) for v in scaled[d, -HISTORY_VALUES:]), int(state.mean[d]), int(state.var[d]))
                        for d in range(cfg.ndm)])
        events.append(block_events)
    return events, records


def read_records(memory, base, channels, ndm):
    """Per trial (y values, mean, variance) of the record dump, or None where unwritten."""
    found = []
    for d in range(ndm):
        address = search.record_address(d, channels, base)
        beats = [memory.get(address + search.BEAT_BYTES * k) for k in range(RECORD_BEATS)]
        if any(beat is None for beat in beats):
            found.append(None)
            continue
        values = np.frombuffer(b"".join(beats[:4]), dtype="<i2")
        stats = int.from_bytes(beats[4], "little")
        mean = stats & 0xFFFFFFFF
        mean -= (mean >> 31) << 32
        variance = (stats >> 32) & ((1 << 56) - 1)
        found.append((tuple(int(v) for v in values), mean, variance))
    return found


def candidate_problems(design, model):
    problems = []
    width = 1 << max(design.width_log2, model.width_log2)
    expected = model.snr / (1 << search.SNR_FRAC_BITS)
    if design.dm != model.dm:
        problems.append(f"DM {design.dm}, model {model.dm}")
    if abs(design.sample - model.sample) > width:
        problems.append(f"t {design.sample}, model {model.sample}")
    if abs(design.width_log2 - model.width_log2) > 1:
        problems.append(f"width {1 << design.width_log2}, model {1 << model.width_log2}")
    if abs(design.snr - expected) > SNR_TOLERANCE * expected:
        problems.append(f"S/N {design.snr:.2f}, model {expected:.2f}")
    return problems


def same_candidates(found, expected, threshold):
    """Problems between design and model candidates, any order, empty when they agree.

    A candidate within the S/N tolerance of the threshold may be missing or extra.
    """
    margin = threshold * (1.0 + SNR_TOLERANCE)
    left = list(found)
    problems = []
    for want in expected:
        hits = [got for got in left if not candidate_problems(got, want)]
        if hits:
            left.remove(hits[0])
        elif want.snr / (1 << search.SNR_FRAC_BITS) >= margin:
            problems.append(f"model {ss.describe(want)} missing")
    problems.extend(f"extra {ss.describe(got)}" for got in left if got.snr >= margin)
    return problems


def outcomes(events, cfg):
    """Every outcome that a restart allows, as (blocks done, events of the cut block, candidates).

    Blocks before the cut block are searched in full. The cut block's rows up to any drain
    position are searched and the rest are stale, so its clusters closed up to there are
    candidates and its open clusters are dropped.
    """
    result = []
    for cut in range(len(events) + 1):
        done = [event for block in events[:cut] for event in block]
        tail = events[cut] if cut < len(events) else []
        for taken in range(len(tail) + 1):
            if cut < len(events) and taken == len(tail):
                continue
            sifter = search.Sifter(cfg, integer=True)
            queued = sifter.run(done + tail[:taken]).queued
            trials = {event.dm for event in tail[:taken] if event.kind == search.DM_END}
            result.append((cut, taken, trials, queued))
    return result


def records_allowed(found, records, cut, trials):
    """Problems of the record dump under one outcome, empty when it is allowed.

    Trial d holds the record of the last block whose rows of d were all taken before the
    restart, or of the block before it when that write-back had not started.
    """
    problems = []
    for d, record in enumerate(found):
        last = cut if d in trials else cut - 1
        allowed = {last, last - 1}
        matched = {block for block in allowed if block >= 0 and record == records[block][d]}
        if record is None and -1 in allowed:
            matched.add(-1)
        if matched:
            continue
        seen = [block for block in range(len(records)) if record == records[block][d]]
        if record is None:
            what = "unwritten"
        elif seen:
            what = f"of block {seen[0]}"
        else:
            what = "of no block in the model"
        problems.append(f"trial {d}: record {what}, allowed blocks {sorted(allowed)}")
    return problems


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    verdict = io.Verdict("top_mode_inflight")
    p = gen.plan(seed, io.read_adc_beats(os.path.join(outdir, "beats.txt")))
    inst = gen.instance()
    cfg = inst.cfg
    base = inst.window_base
    regs = io.read_regs(outdir)
    for name in ("old_ring.txt", "old_records.txt"):
        if not os.path.exists(os.path.join(outdir, name)):
            verdict.check(False, f"{name} is missing")
            verdict.finish()
    commit_beat = regs.get("commit_beats")
    verdict.check(commit_beat is not None and channelizer.change_beat(p.beats, commit_beat, gen.OLD_M) == p.landing,
                  f"commit at beat {commit_beat} lands at beat {p.landing}, as planned")

    # Channel stream across the change
    print("top_mode_inflight: running the channelizer model", flush=True)
    received, _ = io.received_frames(outdir)
    changes = [channelizer.ModeChange(0, p.old, ss.FIRST_HOP), channelizer.ModeChange(p.landing, p.new)]
    hops, result, report = checker.check_mode_changes(received, p.beats, p.old, changes, tolerance=iso.CHANNEL_LSB,
                                                      allow_drops=False, max_tail=0)
    verdict.extend(report.errors)
    verdict.check(not report.errors, f"channel stream: first hops {hops}, {len(report.matched)} frames match")
    epochs = sorted({frame.epoch for frame in result.frames})
    old_frames = [frame for frame in result.frames if frame.epoch == epochs[0]]
    new_frames = [frame for frame in result.frames if frame.epoch == epochs[-1]]
    verdict.check(regs.get("OLD_START_FRAME") == old_frames[0].number,
                  f"old START_FRAME {regs.get('OLD_START_FRAME')}, model {old_frames[0].number}")

    # Old ring at the epoch against the model
    old_out, _ = ss.normalized_samples(old_frames, cfg)
    memory = io.read_memory(os.path.join(outdir, "old_ring.txt"), search.BEAT_BYTES)
    ring_out, present = ring_samples(memory, base, gen.OLD_M, old_out.shape[0])
    written = int(np.argmin(present)) if not present.all() else present.shape[0]
    blocks = ready_blocks(cfg, written)
    needed = search.block_ready_sample(cfg, blocks - 1) // search.TILE + 1 if blocks else 0
    error = np.abs(ring_out[:needed * search.TILE] - old_out[:needed * search.TILE])
    settled = error[SETTLED_TILES * search.TILE:]
    verdict.info(f"old ring: tiles 0 to {SETTLED_TILES - 1} differ from the model by up to "
                 f"{int(error[:SETTLED_TILES * search.TILE].max())} codes while the normalizer settles")
    rare = int((settled > 1).sum())
    verdict.check(needed > SETTLED_TILES and settled.max() <= SAMPLE_TOLERANCE and rare <= RARE_FRACTION * settled.size,
                  f"old ring: tiles {SETTLED_TILES} to {needed - 1} within {SAMPLE_TOLERANCE} codes of the model, "
                  f"{int((settled == 1).sum())} samples off by one and {rare} by two, {written} whole tiles written")
    verdict.info(f"old stream: {old_out.shape[0]} samples, blocks 0 to {blocks - 1} ready")

    # Old blocks searched from the ring's own samples, which makes every sum exact
    events, records = search_blocks(ring_out, cfg, p.old_table, blocks)
    for block, block_events in enumerate(events):
        peaks = [event for event in block_events if event.kind == search.PEAK]
        verdict.info(f"model block {block}: {len(peaks)} peaks in trials {sorted({e.dm for e in peaks})}")
    found = iso.parse_tagged(regs, "old", gen.OLD_READS)
    threshold = cfg.snr_thresh / (1 << search.SNR_FRAC_BITS)
    record_beats = io.read_memory(os.path.join(outdir, "old_records.txt"), search.BEAT_BYTES)
    stored = read_records(record_beats, base, gen.OLD_M, cfg.ndm)
    verdict.info(f"old stream: {len(found)} candidates {[ss.describe(item) for item in found]}")

    held = []
    for d, record in enumerate(stored):
        seen = [block for block in range(blocks) if record is not None and record == records[block][d]]
        held.append("unwritten" if record is None else f"block {seen[0]}" if seen else "no model block")
    verdict.info(f"old records by trial: {held}")

    # Find the outcomes that the candidates and the records both allow. A block that
    # BLOCK_COUNT counted at the epoch took its last row before the restart.
    counted = regs.get("epoch_BLOCK_COUNT")
    verdict.check(counted is not None, f"BLOCK_COUNT {counted} at the epoch, so blocks 0 to "
                  f"{(counted or 0) - 1} were searched in full")
    choices = [choice for choice in outcomes(events, cfg) if counted is None or choice[0] >= counted]
    matching = [choice for choice in choices if not same_candidates(found, choice[3], threshold)]
    allowed = [choice for choice in matching if not records_allowed(stored, records, choice[0], choice[2])]
    full = [choice for choice in choices if choice[0] == blocks]
    if not full:
        verdict.check(False, f"BLOCK_COUNT {counted} at the epoch exceeds the {blocks} ready blocks")
        verdict.finish()
    verdict.check(len(full[0][3]) > 0, f"model: {len(full[0][3])} candidates from the old stream's blocks in full")
    if not matching:
        nearest = min(choices, key=lambda choice: len(same_candidates(found, choice[3], threshold)))
        verdict.check(False, f"old candidates match no outcome the restart allows, nearest: blocks {nearest[0]} "
                      f"in full and {nearest[1]} events of the next, "
                      f"{same_candidates(found, nearest[3], threshold)}")
    elif not allowed:
        for cut, taken, trials, _ in matching[:3]:
            verdict.extend([f"blocks {cut} in full, trials {sorted(trials)} of the next: {problem}"
                            for problem in records_allowed(stored, records, cut, trials)])
        verdict.check(False, "old records match no outcome that the candidates allow")
    else:
        for cut, taken, trials, _ in allowed:
            verdict.info(f"allowed: blocks 0 to {cut - 1} in full, then {taken} events of block {cut}, its "
                         f"trials {sorted(trials)} whole")
        verdict.check(True, f"old candidates and records match {len(allowed)} outcomes that the restart allows")
        settled = regs.get("settled_BLOCK_COUNT")
        counts = set()
        for cut, _, _, _ in allowed:
            counts.update({cut, cut + 1} if cut < blocks else {cut})
        verdict.check(settled in counts, f"BLOCK_COUNT {settled} after the restart, allowed {sorted(counts)}")

    # Window fetches from the epoch: only the last ready block's, and none after the restart
    bursts = []
    path = os.path.join(outdir, "read_groups.txt")
    if os.path.exists(path):
        with open(path, encoding="ascii") as handle:
            bursts = [(int(fields[0]), int(fields[1], 16)) for fields in (line.split() for line in handle) if fields]
    epoch = regs.get("epoch_clock")
    settled_clock = regs.get("settled_clock")
    verdict.check(bool(bursts) and epoch is not None and settled_clock is not None,
                  f"{len(bursts)} window fetch bursts logged, epoch at clock {epoch}")
    if epoch is None or settled_clock is None:
        verdict.finish()
    first_row = search.BLOCK * (blocks - 1) // search.TILE
    rows = range(first_row, first_row + search.tiles_per_window(cfg))
    tile_bytes = 16 * gen.OLD_M
    before = [clock for clock, _ in bursts if clock < epoch]
    window = [(clock, address) for clock, address in bursts if epoch <= clock < epoch + RESTART_CLOCKS]
    foreign = [(clock, address) for clock, address in window if (address - base) // tile_bytes not in rows]
    late = [(clock, address) for clock, address in bursts if epoch + RESTART_CLOCKS <= clock < settled_clock]
    verdict.check(not foreign, f"{len(window)} fetch bursts from the epoch to the restart, {len(foreign)} of them "
                  f"outside block {blocks - 1}'s window rows {rows.start} to {rows.stop - 1} "
                  f"{[(clock, hex(address)) for clock, address in foreign[:4]]}")
    verdict.check(not late, f"{len(late)} fetch bursts from the restart until the new stream can be ready "
                  f"{[(clock, hex(address)) for clock, address in late[:4]]}")

    # Case reached, from the old fetches, the epoch and the outcome
    old_after = [clock for clock, address in window if (address - base) // tile_bytes in rows]
    widest = max(allowed, key=lambda choice: (choice[0], choice[1]), default=None)
    if old_after:
        case = f"block {blocks - 1}'s job still fetching at the epoch, the block dropped"
    elif widest is None:
        case = "no allowed outcome"
    elif widest[0] == blocks:
        case = "old stream's last ready block searched in full before the restart"
    elif widest[2]:
        case = f"block {widest[0]}'s last job draining at the restart, trials up to {sorted(widest[2])} taken"
    else:
        case = f"block {widest[0]}'s last job computing its last channel blocks at the epoch, no whole trial taken"
    verdict.info(f"case: {case}. Last fetch burst before the epoch at clock {before[-1] if before else None}, "
                 f"epoch at clock {epoch}, {regs.get('mem_rule0_hits')} record write bursts from the epoch")

    # New stream from F0 with the new tables
    start = regs.get("inst0_START_FRAME")
    first_new = new_frames[0].number
    verdict.check(start is not None and first_new <= start <= first_new + F0_FRAMES,
                  f"new START_FRAME {start}, first new-mode frame {first_new}, allowed up to {F0_FRAMES} later")
    verdict.check(regs.get("settled_START_FRAME") == start, f"START_FRAME {regs.get('settled_START_FRAME')} "
                  f"after the restart and {start} at the end")
    state = regs.get("inst0_STATE", 0)
    verdict.check(state & (ss.STATE_MASK | ss.FAULT_MASK) == ss.STATE_RUNNING, f"instance running (STATE {state:#x})")
    if start is None:
        verdict.finish()
    total = regs.get("inst0_BLOCK_COUNT")
    settled = regs.get("settled_BLOCK_COUNT")
    new_count = None if total is None or settled is None else total - settled
    new_blocks = iso.check_block_count(verdict, "new stream", new_count, result.frame_count, cfg, start)
    model = iso.model_search_frames(result.frames, start, cfg, p.new_table, new_blocks)
    new_found = iso.parse_tagged(regs, "new", gen.NEW_READS)
    verdict.info(f"new stream: {new_blocks} blocks, {len(new_found)} design and {len(model.queued)} model candidates")
    verdict.check(len(model.queued) >= 1, "new stream: model candidates to compare")
    ss.match_sets(verdict, "new stream", new_found, model.queued, threshold)
    verdict.finish()


if __name__ == "__main__":
    main()
