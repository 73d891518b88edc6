"""Shared stimulus and checks of the instance isolation tests."""

import os
from dataclasses import dataclass

import numpy as np

import search_stim as ss
from search_stim import channelizer, io, search
from cor_model import checker, ring

# Memory responses and error rule directions of the harness
RESP_SLVERR = 2
RESP_DECERR = 3
RULE_READ = 0
RULE_WRITE = 1
RULE_ANY_ID = 16

# AXI IDs of the memory port
ID_RING = 0
ID_RECORD_WRITE = 5
ID_FETCH = 8
ID_RECORD_READ = 9

# Instance interrupt bits
IRQ_CAND = 1 << 0
IRQ_FAULT = 1 << 1
IRQ_QUEUE_DROP = 1 << 2
INST_IRQ_ENABLE = 0xA4
TRIG_STATUS = 0x98

FAULT_SHIFT = 4
FAULT_AXI_RESP = 2

# Voltage ring of the isolation tests
NSEG = 16
SEG_LOG2 = 16

# Clocks of the segment table clear after a ring enable, with margin
RING_CLEAR_CLOCKS = 1200

# Channel values may differ from the model by 2 LSB where the FFT's rounding, which is not
# bit-exact, meets the requantizer's clamp
CHANNEL_LSB = 2

# Clocks of one frame at M = 256
FRAME_CLOCKS = ss.M // 4


def ring_region(base, cfg, m=ss.M):
    """First and last byte of an instance's filterbank ring."""
    return base, base + search.RING_SAMPLES * cfg.channels(m) - 1


def record_region(base, cfg, m=ss.M):
    """First and last byte of an instance's boxcar records."""
    first = base + search.RING_SAMPLES * cfg.channels(m)
    return first, first + search.RECORD_BYTES * cfg.ndm - 1


def configure(script, insts, config, table, irq_enable=0):
    """Channelizer, ring and every instance, all started before the first sample."""
    for line in ss.channel_setup(config, table).lines:
        script.add(line)
    ss.ring_setup(script, NSEG, SEG_LOG2)

    # Slot 0 starts at the first frame start after the segment table clear, so the stream
    # must wait for the clear for the ring to start at frame 0
    script.add("wait_clocks", RING_CLEAR_CLOCKS)
    for index, inst in enumerate(insts):
        ss.write_instance(script, index, inst)
        script.write(ss.inst_reg(index, INST_IRQ_ENABLE), irq_enable)
        ss.commit(script, index, ss.COMMIT_OK, ss.STATE_RUNNING)
        script.write(ss.inst_reg(index, ss.INST_IRQ_STATUS), 0x3F)


def beat_of_frame_end(frame):
    """ADC beats accepted when frame ``frame`` (design numbering) has its last sample."""
    samples = ss.samples_for_frames(frame + 1)
    return -(-samples // channelizer.BEAT_SAMPLES)


def read_globals(script, tag=""):
    for name in ("FRAME_COUNT", "RING_DROP_COUNT", "FRAME_DROP_COUNT", "RING_STATUS", "RING_SLOT"):
        script.read(getattr(io, name), tag + name)


def check_globals(verdict, regs, frames, tag=""):
    """Channelizer and ring counters after a run of ``frames`` frames."""
    verdict.check(regs.get(tag + "FRAME_COUNT") == frames,
                  f"{tag}FRAME_COUNT {regs.get(tag + 'FRAME_COUNT')}, expected {frames}")
    for name in ("RING_DROP_COUNT", "FRAME_DROP_COUNT"):
        verdict.check(regs.get(tag + name) == 0, f"{tag}{name} {regs.get(tag + name)}")
    status = regs.get(tag + "RING_STATUS", 0)
    verdict.check(status & 0x7 == 1, f"{tag}RING_STATUS {status:#x}, running with no fault")


def check_channel_stream(verdict, outdir, model):
    """Every channel frame against the model, none dropped."""
    frames, _ = io.received_frames(outdir)
    report = checker.check_frame_sequence(frames, model, tolerance=CHANNEL_LSB, allow_drops=False,
                                          max_tail=0)
    verdict.extend(report.errors)
    verdict.check(not report.errors, f"channel stream: {len(report.matched)} frames match the "
                  f"model")


def check_ring(verdict, outdir, model, base=ss.RING_BASE):
    """Ring memory against the model, in bytes whose frame has content."""
    memory = {}
    with open(os.path.join(outdir, "ring.txt"), encoding="ascii") as handle:
        for line in handle:
            fields = line.split()
            if len(fields) == 2:
                memory[int(fields[0], 16)] = int(fields[1], 16).to_bytes(64, "little")
    images = []
    for fill in (0x00, 0xFF):
        frames_bytes = []
        for frame in model:
            data = bytes([fill]) * (4 * frame.M) if frame.chan8 is None \
                else ring.frame_bytes(frame.chan8)
            frames_bytes.append((frame.number, frame.epoch, data))
        images.append(ring.expected_ring(frames_bytes, base, SEG_LOG2, NSEG))
    image, other = images
    mismatches = 0
    beats = 0
    for segment, data in image.memory.items():
        for offset in range(0, image.seg_bytes, 64):
            if not any(image.written[segment][offset:offset + 64]):
                continue
            beats += 1
            got = memory.get(image.address(segment, offset))
            if got is None:
                mismatches += 1
                continue
            for index in range(64):
                want = data[offset + index]
                step = ((got[index] - want + 128) & 0xFF) - 128
                if want == other.memory[segment][offset + index] and abs(step) > CHANNEL_LSB:
                    mismatches += 1
                    break
    verdict.check(mismatches == 0 and beats > 0,
                  f"ring: {mismatches} of {beats} beats differ from the model")
    return image


def dump_ring(script):
    script.add("dump", f"{ss.RING_BASE:x}", f"{NSEG << SEG_LOG2:x}", "ring.txt")


@dataclass
class LoggedCandidate:
    """A candidate taken by the harness's candidate watch."""

    candidate: ss.DesignCandidate
    rise_clock: int
    rise_beats: int
    beat_clock: int

    def clock_of_beat(self, beat):
        """Clock at which ADC beat number ``beat`` (1 = first) entered the design."""
        return self.beat_clock - (self.rise_beats - beat)


def read_cand_log(outdir):
    """Candidates of the watch, by instance, in arrival order."""
    logged = {}
    path = os.path.join(outdir, "cand_log.txt")
    if not os.path.exists(path):
        return logged
    with open(path, encoding="ascii") as handle:
        for line in handle:
            fields = line.split()
            if len(fields) != 10 or fields[0] != "cand":
                continue
            index = int(fields[1])
            words = [int(word, 16) for word in fields[6:10]]
            candidate = ss.DesignCandidate(
                words[0] | ((words[1] & 0xFFFF) << 32), words[2] & 0x7FF,
                (words[2] >> 11) & 0x7, ((words[2] >> 16) & 0xFFFF) / (1 << search.SNR_FRAC_BITS),
                words[3] & 0xFFFF, (words[3] >> 16) & 0xFFFF, tuple(words))
            logged.setdefault(index, []).append(
                LoggedCandidate(candidate, int(fields[3]), int(fields[4]), int(fields[5])))
    return logged


def parse_tagged(regs, prefix, count):
    """Candidates read under tags PREFIX_<k>_<word>, empty heads left out."""
    found = []
    for k in range(count):
        words = [regs.get(f"{prefix}_{k}_{word}") for word in range(4)]
        if None in words or not any(words):
            continue
        found.append(ss.DesignCandidate(
            words[0] | ((words[1] & 0xFFFF) << 32), words[2] & 0x7FF, (words[2] >> 11) & 0x7,
            ((words[2] >> 16) & 0xFFFF) / (1 << search.SNR_FRAC_BITS), words[3] & 0xFFFF,
            (words[3] >> 16) & 0xFFFF, tuple(words)))
    return found


def read_tagged(script, index, prefix, count):
    """Read and pop ``count`` candidates of an instance under tags PREFIX_<k>_<word>."""
    script.log(f"reading {count} candidates of instance {index} as {prefix}")
    for k in range(count):
        for word in range(4):
            script.read(ss.inst_reg(index, ss.CAND_HEAD0 + 4 * word), f"{prefix}_{k}_{word}")
        script.write(ss.inst_reg(index, ss.CAND_POP), 1)


def same_words(verdict, label, found, expected):
    """Two candidate lists equal word for word and in order."""
    got = [item.words for item in found]
    want = [item.words for item in expected]
    verdict.check(got == want, f"{label}: {len(got)} candidates, {len(want)} in the reference, "
                  f"equal word for word" if got == want else
                  f"{label}: candidates {[ss.describe(item) for item in found]} differ from "
                  f"the reference {[ss.describe(item) for item in expected]}")


def read_counters(script, index, prefix):
    """Instance counters under tags PREFIX<index>_<name>."""
    for name, offset in (("STATE", ss.STATE), ("LOAD", ss.LOAD), ("START_FRAME", ss.START_FRAME),
                         ("CAND_LEVEL", ss.CAND_LEVEL), ("EXCISED_COUNT", ss.EXCISED_COUNT),
                         ("QUOTA_DROP_COUNT", ss.QUOTA_DROP_COUNT),
                         ("QUEUE_DROP_COUNT", ss.QUEUE_DROP_COUNT),
                         ("BLOCK_COUNT", ss.BLOCK_COUNT)):
        script.read(ss.inst_reg(index, offset), f"{prefix}{index}_{name}")


def block_end_clock(logged, cfg, start_frame, first_beat=0):
    """Clock at which the last sample of the candidate's block entered the design.

    The harness counts ADC beats over every playback, so ``first_beat`` is the count at which
    the playback of this stream began.
    """
    block = logged.candidate.sample // search.BLOCK
    last_frame = start_frame + (search.BLOCK * (block + 1)) * cfg.nt - 1
    return logged.clock_of_beat(first_beat + beat_of_frame_end(last_frame))


def block_clocks(cfg, m=ss.M):
    """Clocks of one block of the instance."""
    return search.BLOCK * cfg.nt * (m // 4)


def block_range(total_frames, cfg, start_frame):
    """Fewest and most blocks a stream can search, (low, high).

    The high count takes a block as ready once its samples and D_max more are in the ring. The
    low count also waits for the SK window holding the last of them to close, and for the
    sample after it, because the detector passes a sample on only when the next one starts.
    """
    high = ss.expected_blocks(total_frames, cfg, start_frame)
    samples = (total_frames - start_frame) // cfg.nt
    low = 0
    while True:
        last = search.BLOCK * low + search.BLOCK - 1 + search.delay_max(cfg)
        window_end = (last // cfg.nsk + 1) * cfg.nsk - 1
        if window_end > samples - 2:
            break
        low += 1
    return min(low, high), high


def check_block_count(verdict, label, count, total_frames, cfg, start_frame):
    """BLOCK_COUNT within the range of block_range, returned for the model run."""
    low, high = block_range(total_frames, cfg, start_frame)
    ok = count is not None and low <= count <= high
    verdict.check(ok, f"{label}: BLOCK_COUNT {count}, expected {low} to {high}")
    return count if ok else high


def model_search_frames(frames, start_frame, cfg, table, blocks):
    """Search one instance's stream from ``start_frame`` at the channel count of that frame."""
    chosen = frames[start_frame:]
    m = chosen[0].M
    empty = np.zeros((2, m), dtype=np.complex128)
    chan = np.stack([empty if frame.chan18_double is None else frame.chan18_double
                     for frame in chosen])
    invalid = np.array([bool(frame.flags["invalid"]) or bool(frame.flags["gap"])
                        for frame in chosen])
    power = search.stokes_i_int(chan)
    samples, excise = search.integrate(power, invalid, cfg.nf, cfg.nt)
    out, _ = search.normalize(samples, excise, cfg.norm_log2, integer=True)
    delay = search.delays(cfg, table)
    state = search.boxcar_state(cfg.ndm, integer=True)
    events = []
    for block in range(blocks):
        series = search.dedisperse(out, delay, block)
        block_events, _, _ = search.boxcar_block(series, block, cfg, state, integer=True)
        events.extend(block_events)
    return search.Sifter(cfg, integer=True).run(events)


def add_pulse(value, rng, config, table, pulse, first_sample):
    """Add a dispersed pulse to one polarization's samples.

    The pulse's frame is a mode frame index counted from ``first_sample``, the mode's sample 0.
    Channel k is a tone at the channel centre, on for the samples that the filter windows of
    its frames centre on.
    """
    m = config.M
    hop = channelizer.hop(m)
    centre = channelizer.TAPS * m // 2 - hop // 2
    amplitude = ss.tone_amplitude(config, ss.pulse_rise(pulse, m))
    onsets = ss.pulse_onsets(pulse, table)
    phases = rng.uniform(0.0, 2.0 * np.pi, m)
    count = value.shape[0]
    for k in range(m):
        first = first_sample + int(onsets[k]) * hop + centre
        last = min(first_sample + (int(onsets[k]) + pulse.width) * hop + centre, count)
        if first >= last:
            continue
        span = np.arange(first, last)
        value[first:last] += amplitude * np.exp(1j * (2.0 * np.pi * k * span / m + phases[k]))
