#!/usr/bin/env python3
"""Mixed search test: drops, faults, block rate, candidates, records and dumps."""

import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "top_search_pulse"))
sys.path.insert(0, HERE)

import gen  # noqa: E402  before dump_stim, whose folder holds another gen

sys.path.insert(1, os.path.join(HERE, "..", "top_dump_span"))

import dump_stim as ds  # noqa: E402
import iso_stim as iso  # noqa: E402
import search_stim as ss  # noqa: E402
from search_stim import io, search  # noqa: E402
from cor_model import trigger  # noqa: E402
from cor_model.fixed import saturate  # noqa: E402

IRQ_FRAME_DROP = 1 << 3
IRQ_RING_FAULT = 1 << 4
IRQ_RING_DROP = 1 << 7

RECORD_BEATS = search.RECORD_BYTES // search.BEAT_BYTES
RECORD_VALUES = 128

# Window fetch beats a clock above which a packet counts as sent beside a busy fetch
BUSY_FETCH = 0.2

# Longest pause between dump packets of seed 4 while the fetch-heavy instances search, the
# 16,000 clocks between its pulses and room for the candidate to close
DUMP_PAUSE_CLOCKS = 25000


def read_pairs(path):
    """Lines 'name value' of a harness file, as a dict of ints."""
    values = {}
    with open(path, encoding="ascii") as handle:
        for line in handle:
            fields = line.split()
            if len(fields) == 2:
                values[fields[0]] = int(fields[1])
    return values


def check_globals(verdict, regs, outdir, model, frames):
    """No dropped frame at the output or in the ring, and the whole stream against the model."""
    for name in ("RING_DROP_COUNT", "FRAME_DROP_COUNT"):
        verdict.check(regs.get(name) == 0, f"{name} {regs.get(name)}")
    status = regs.get("RING_STATUS", 0)
    verdict.check(status & 0x7 == 1, f"RING_STATUS {status:#x}, running with no fault")
    irq = regs.get("IRQ_STATUS", 0)
    verdict.check(irq & (IRQ_FRAME_DROP | IRQ_RING_FAULT | IRQ_RING_DROP) == 0,
                  f"no drop or ring fault interrupt (IRQ_STATUS {irq:#x})")
    verdict.check(regs.get("FRAME_COUNT") == frames,
                  f"FRAME_COUNT {regs.get('FRAME_COUNT')}, expected {frames}")
    verdict.check(regs.get("chan_frames") == frames,
                  f"{regs.get('chan_frames')} frames on the channel stream, expected {frames}")
    for point in range(len(gen.CHECKPOINTS)):
        drops = regs.get(f"point{point}_RING_DROP_COUNT")
        verdict.check(drops == 0, f"checkpoint {point}: RING_DROP_COUNT {drops}")
    iso.check_channel_stream(verdict, outdir, model)


def check_block_rate(verdict, regs, insts, frames, seed):
    """BLOCK_COUNT at every checkpoint and at the end of the input against the blocks ready.

    Where the memory latency lies beyond the port's design point, only the final count
    and the order of counts and readiness are checked, and the waits are printed.
    """
    allowed, waits, _ = gen.allowed_clocks(insts, frames)
    if not gen.rate_bounded(seed):
        verdict.info(f"memory latency {gen.memory_latency(seed)} clocks: block waits measured, "
                     f"not held to the scheduler bound")
        allowed = [regs.get("final_clock", 0)] * len(insts)
    points = [f"point{point}" for point in range(len(gen.CHECKPOINTS))] + ["end"]
    ss.check_block_rate(verdict, regs, insts, frames, gen.M, points, allowed, waits, gen.READ_CLOCKS)


def check_instances(verdict, regs, insts, table, model, chosen):
    """State, drops and candidates of every instance against the model."""
    for index, inst in enumerate(insts):
        cfg = inst.cfg
        prefix = f"inst{index}_"
        state = regs.get(prefix + "STATE", 0)
        verdict.check(state & (ss.STATE_MASK | ss.FAULT_MASK) == ss.STATE_RUNNING,
                      f"instance {index}: running with no fault cause (STATE {state:#x})")
        for counter in ("QUEUE_DROP_COUNT", "QUOTA_DROP_COUNT"):
            verdict.check(regs.get(prefix + counter) == 0,
                          f"instance {index}: {counter} {regs.get(prefix + counter)}")
        start = regs.get(prefix + "START_FRAME", 0)
        blocks = ss.expected_blocks(gen.FRAMES, cfg, start)
        _, _, result, _ = ss.model_search(model, start, cfg, table, integer=True, blocks=blocks)
        found, _ = ss.parse_candidates(regs, index, min(len(result.queued) + 8,
                                                        search.QUEUE_DEPTH))
        found = [item for item in found if any(item.words)]
        threshold = cfg.snr_thresh / (1 << search.SNR_FRAC_BITS)
        ss.match_sets(verdict, f"instance {index}", found, result.queued, threshold)

        # Pulses of the one-trial instance found at their sample
        if index != gen.DUMP_INDEX:
            continue
        for _, pulse in [item for item in chosen if item[0] == index]:
            sample = ss.pulse_sample(pulse, cfg, start)
            if sample // search.BLOCK >= blocks:
                continue
            hits = [item for item in found if abs(item.sample - sample) <= 1 << item.width_log2]
            verdict.check(bool(hits), f"instance {index}: pulse ending at sample {sample} found "
                          f"({[ss.describe(item) for item in hits]})")


def ring_samples(memory, base, channels, tiles):
    """Samples s_c(t) of the first tiles of a ring dump, or None if a beat is missing."""
    tile_bytes = 16 * channels
    chunks = []
    for tile in range(tiles):
        for offset in range(0, tile_bytes, search.BEAT_BYTES):
            beat = memory.get(base + tile_bytes * tile + offset)
            if beat is None:
                return None
            chunks.append(beat)

    # Beat q of a tile holds 16 samples of each of channels 4q to 4q + 3
    raw = np.frombuffer(b"".join(chunks), dtype=np.int8).astype(np.int64)
    values = raw.reshape(tiles, channels, search.TILE)
    return values.transpose(0, 2, 1).reshape(tiles * search.TILE, channels)


def stored_records(memory, base, channels, ndm):
    """(y values, mean, variance) of each trial's record dump, or None where a beat is missing."""
    found = []
    for d in range(ndm):
        address = search.record_address(d, channels, base)
        beats = [memory.get(address + search.BEAT_BYTES * k) for k in range(RECORD_BEATS)]
        if None in beats:
            found.append(None)
            continue
        values = np.frombuffer(b"".join(beats[:4]), dtype="<i2")
        stats = int.from_bytes(beats[4], "little")
        mean = stats & 0xFFFFFFFF
        mean -= (mean >> 31) << 32
        found.append((tuple(int(v) for v in values), mean, (stats >> 32) & ((1 << 56) - 1)))
    return found


def ring_search(out, cfg, table, blocks):
    """Events of a search of the ring's own samples, and each trial's record after it."""
    delay = search.delays(cfg, table)
    state = search.boxcar_state(cfg.ndm, integer=True)
    events = []
    shift = cfg.box_shift
    scaled = None
    for block in range(blocks):
        series = search.dedisperse(out, delay, block).astype(np.int64)
        mean = state.mean.copy()
        block_events, _, _ = search.boxcar_block(series, block, cfg, state, integer=True)
        events.extend(block_events)
        centred = (series << 8) - mean[:, None] + (1 << (shift + 7))
        scaled = saturate(centred >> (shift + 8), search.BOX_W)[0]
    records = [(tuple(int(v) for v in scaled[d, -RECORD_VALUES:]), int(state.mean[d]),
                int(state.var[d])) for d in range(cfg.ndm)]
    return events, records


def check_ring_search(verdict, regs, outdir, insts, table):
    """Records and candidates of every instance against a search of its own ring.

    The dedispersed sums, the scaled values and the running statistics are exact, so the
    records must match bit for bit. Only the S/N scaling differs from the model here, which
    separates a fault of the search from a difference of the detector.
    """
    for index, inst in enumerate(insts):
        cfg = inst.cfg
        label = f"instance {index}, own ring"
        channels = cfg.channels(gen.M)
        start = regs.get(f"inst{index}_START_FRAME", 0)
        blocks = ss.expected_blocks(gen.FRAMES, cfg, start)
        tiles = gen.ring_tiles(gen.FRAMES - start)
        names = [os.path.join(outdir, f"{kind}{index}.txt") for kind in ("ring", "records")]
        missing = [name for name in names if not os.path.exists(name)]
        if missing:
            verdict.check(False, f"{label}: {missing} missing")
            continue
        out = ring_samples(io.read_memory(names[0], search.BEAT_BYTES), inst.window_base, channels,
                           tiles)
        if out is None:
            verdict.check(False, f"{label}: a ring beat of the first {tiles} tiles is missing")
            continue
        events, expected = ring_search(out, cfg, table, blocks)
        stored = stored_records(io.read_memory(names[1], search.BEAT_BYTES), inst.window_base,
                                channels, cfg.ndm)
        wrong = [d for d in range(cfg.ndm) if stored[d] != expected[d]]
        verdict.check(not wrong, f"{label}: records after block {blocks - 1} match in "
                      f"{cfg.ndm - len(wrong)} of {cfg.ndm} trials, differing trials {wrong}")

        # Candidates against the search of the same samples
        result = search.Sifter(cfg, integer=True).run(events)
        found, _ = ss.parse_candidates(regs, index, min(len(result.queued) + 8, search.QUEUE_DEPTH))
        found = [item for item in found if any(item.words)]
        threshold = cfg.snr_thresh / (1 << search.SNR_FRAC_BITS)
        ss.match_sets(verdict, label, found, result.queued, threshold)


def check_dumps(verdict, regs, outdir, insts, model, seed):
    """Every span of the dumping instance against the model's walk and the channel stream."""
    inst = insts[gen.DUMP_INDEX]
    cfg = inst.cfg
    prefix = f"inst{gen.DUMP_INDEX}_"
    start = regs.get(prefix + "START_FRAME", 0)
    packets = ds.read_packets(verdict, outdir)
    groups = ds.group_packets(packets)
    model_slots = trigger.slot_stream(ds.model_ring_frames(model), gen.seg_log2(seed))
    stream, problems = ds.stream_ring_frames(outdir)
    verdict.extend(problems)
    exact_slots = trigger.slot_stream(stream, gen.seg_log2(seed))

    found, _ = ss.parse_candidates(regs, gen.DUMP_INDEX, search.QUEUE_DEPTH)
    over = [item for item in found if any(item.words)
            and int(round(item.snr * (1 << search.SNR_FRAC_BITS))) >= cfg.dump_thresh]
    spans = {}
    for item in over:
        first, end, count = search.trigger_span(item, cfg, start, inst.dump_pre, inst.dump_post,
                                                gen.M, gen.seg_log2(seed))
        spans[(first, end)] = (item, count)
    verdict.check(len(groups) >= 1, f"{len(groups)} spans dumped from {len(over)} candidates at "
                  f"the dump threshold")
    sent = 0
    for key in sorted(groups):
        got = groups[key]
        label = f"span {key[1]} of instance {key[0]}"
        verdict.check(key[0] == gen.DUMP_INDEX, f"{label}: sent by the dumping instance")
        first, end = got[0].first, got[0].end
        match = spans.get((first, end))
        verdict.check(match is not None, f"{label}: frames {first} to {end} are the span of a "
                      f"queued candidate at the dump threshold")
        if match is None:
            continue
        verdict.check(match[1] <= inst.pin_quota, f"{label}: {match[1]} segments within the "
                      f"quota of {inst.pin_quota}")
        walk = ds.check_span(verdict, label, got, first, end, gen.DUMP_INDEX, key[1], model_slots,
                             exact_slots, inst.pin_quota, lost=())
        verdict.check(not walk.cut, f"{label}: not cut at the quota")
        sent += len(got)
    verdict.check(regs.get(prefix + "DUMP_COUNT") == sent,
                  f"DUMP_COUNT {regs.get(prefix + 'DUMP_COUNT')}, {sent} packets received")
    refused = regs.get(prefix + "TRIG_REFUSED_COUNT")
    verdict.check(refused == len(over) - len(groups),
                  f"TRIG_REFUSED_COUNT {refused}, {len(over)} requests and {len(groups)} spans")


def report_dumps(verdict, outdir):
    """Dump stream bandwidth and dump reads while the window fetch takes its share."""
    path = os.path.join(outdir, "dump_watch.txt")
    if not os.path.exists(path):
        verdict.check(False, "dump_watch.txt is missing")
        return []
    packets = []
    reads = []
    peak = None
    with open(path, encoding="ascii") as handle:
        for line in handle:
            fields = line.split()
            if fields[0] == "packet":
                packets.append([int(field) for field in fields[1:]])
            elif fields[0] == "read":
                reads.append((int(fields[1]), int(fields[2])))
            elif fields[0] == "dump_reads_peak":
                peak = int(fields[1])
    if not packets:
        verdict.check(False, "no dump packet logged")
        return packets
    beats = sum(item[3] for item in packets)
    busy = sum(item[2] - item[1] + 1 for item in packets)
    fetch = sum(item[4] for item in packets)
    dumped = sum(item[5] for item in packets)
    total = sum(item[6] for item in packets)
    first = packets[0][1]
    last = packets[-1][2]
    lengths = sorted({length for _, length in reads})
    verdict.info(f"dump stream: {len(packets)} packets, {beats} beats in {busy} clocks inside "
                 f"packets, {64.0 * beats / busy:.1f} bytes a clock ({beats / busy:.3f} beats), "
                 f"{64.0 * beats / (last - first + 1):.1f} bytes a clock from the first header to "
                 f"the last beat ({last - first + 1} clocks)")
    verdict.info(f"dump reads: {len(reads)} bursts of {lengths} beats, "
                 f"{sum(length for _, length in reads)} beats, peak {peak} outstanding")
    verdict.info(f"read beats inside packets: {fetch} window fetch ({fetch / busy:.3f} a clock), "
                 f"{dumped} dump ({dumped / busy:.3f} a clock), {total} in all "
                 f"({total / busy:.3f} a clock)")
    verdict.check(peak is not None and peak <= 2, f"dump reads outstanding peak {peak}, cap 2")

    # Packets beside a busy window fetch, where the engine holds its reads
    busy_packets = [item for item in packets if item[4] >= BUSY_FETCH * (item[2] - item[1] + 1)]
    if busy_packets:
        clocks = sum(item[2] - item[1] + 1 for item in busy_packets)
        beside = sum(item[3] for item in busy_packets)
        fetched = sum(item[4] for item in busy_packets)
        verdict.info(f"packets beside a window fetch of {BUSY_FETCH} beats a clock or more: "
                     f"{len(busy_packets)} of {len(packets)}, {64.0 * beside / clocks:.1f} bytes a "
                     f"clock ({beside / clocks:.3f} beats) in {clocks} clocks, fetch "
                     f"{fetched / clocks:.3f} beats a clock")
    else:
        verdict.info(f"no packet beside a window fetch of {BUSY_FETCH} beats a clock or more")

    # Spacing of dump reads inside packets, which shows the reads given by the 1,024-clock bound
    inside = []
    for item in packets:
        clocks = [clock for clock, _ in reads if item[1] <= clock <= item[2]]
        inside += [later - earlier for earlier, later in zip(clocks, clocks[1:])]
    if inside:
        inside.sort()
        long_gaps = sum(1 for gap in inside if gap >= 1000)
        verdict.info(f"dump read spacing inside packets: median {inside[len(inside) // 2]} clocks, "
                     f"longest {inside[-1]}, {long_gaps} of {len(inside)} gaps of 1,000 clocks or "
                     f"more")
    return packets


def check_dump_cover(verdict, regs, packets):
    """Dump packets from checkpoint 3 to checkpoint 7 with no long pause between spans.

    Seed 4 guards the dump reader's priority only while a dump is in flight beside the
    fetch-heavy search, whose blocks are counted at those checkpoints.
    """
    first = regs.get("point3_clock")
    last = regs.get(f"point{len(gen.CHECKPOINTS) - 1}_clock")
    if None in (first, last) or not packets:
        verdict.check(False, "dump cover: checkpoint clocks or packets missing")
        return
    covered = first
    longest = 0
    for item in sorted(packets, key=lambda entry: entry[1]):
        if item[2] < covered:
            continue
        longest = max(longest, item[1] - covered)
        covered = item[2]
        if covered >= last:
            break
    if covered < last:
        longest = max(longest, last - covered)
    verdict.check(longest <= DUMP_PAUSE_CLOCKS,
                  f"dump in flight from clock {first} to {last} with pauses of at most "
                  f"{longest} clocks, {DUMP_PAUSE_CLOCKS} allowed")


def main():
    outdir, seed = sys.argv[1], int(sys.argv[2])
    verdict = io.Verdict("top_search_mix")
    ds.require_files(verdict, outdir, ["regs_out.txt", "chan.txt", "dump_stream.txt",
                                       "sifter_event_peak.txt"])
    insts, config, table, chosen, frames, model, _ = gen.model_run(seed)
    regs = io.read_regs(outdir)
    if regs.get("final_clock") is None:
        verdict.check(False, "the script did not reach its end")
        verdict.finish()
    verdict.info(f"run of {regs.get('final_clock')} clocks")

    check_globals(verdict, regs, outdir, model, frames)
    check_block_rate(verdict, regs, insts, frames, seed)
    check_instances(verdict, regs, insts, table, model, chosen)
    check_ring_search(verdict, regs, outdir, insts, table)
    check_dumps(verdict, regs, outdir, insts, model, seed)
    packets = report_dumps(verdict, outdir)
    if seed == gen.LONG_DUMP_SEED:
        check_dump_cover(verdict, regs, packets)

    level = read_pairs(os.path.join(outdir, "sifter_event_peak.txt"))
    verdict.info(f"sifter event buffer peak level {level.get('sifter_event_peak')} of "
                 f"{level.get('sifter_event_depth')}")
    verdict.check(level.get("sifter_event_peak", 99) < level.get("sifter_event_depth", 0),
                  "sifter event buffer never full")
    verdict.finish()


if __name__ == "__main__":
    main()
