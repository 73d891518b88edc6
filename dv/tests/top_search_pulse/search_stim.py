"""Search test stimulus, register scripts and model runs."""

import os
import sys
from dataclasses import dataclass

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "tb"))

import cor_tb_io as io  # noqa: E402
from cor_model import channelizer, kurtosis, search  # noqa: E402

M = 256
NOISE_RMS = 20.0
SEED_BASE = 9100

# Global registers and fields missing from the shared list
DELAY_ADDR = 0x040
DELAY_DATA = 0x044
SWAP_DELAY = 1 << 10
ACTIVE_BANKS = 0x7 << 8
EPOCH_SHIFT = 8
EPOCH_MASK = 0xFF << EPOCH_SHIFT
RING_ENABLE = 1

# Instance registers
INST_BASE = 0x1000
INST_STRIDE = 0x100
CMD = 0x00
STATE = 0x04
NDM = 0x08
DM0 = 0x0C
DMSTEP = 0x10
INTEG = 0x14
NORM = 0x18
SK_LOW = 0x1C
SK_HIGH = 0x20
THRESH = 0x24
BOXCAR = 0x28
SIFT = 0x2C
WIN_BASE_LO = 0x30
WIN_BASE_HI = 0x34
WIN_SIZE_LO = 0x38
WIN_SIZE_HI = 0x3C
PIN_QUOTA = 0x40
TOKEN = 0x44
DUMP_SPAN = 0x48
LOAD = 0x4C
START_FRAME = 0x50
CAND_LEVEL = 0x60
CAND_HEAD0 = 0x64
CAND_POP = 0x74
EXCISED_COUNT = 0x80
QUOTA_DROP_COUNT = 0x84
QUEUE_DROP_COUNT = 0x88
TRIG_REFUSED_COUNT = 0x8C
BLOCK_COUNT = 0x90
DUMP_COUNT = 0x94
INST_IRQ_STATUS = 0xA0
SK_FLAG_COUNT = 0xA8

CMD_COMMIT = 1
CMD_STOP = 2
CMD_CLEAR = 4

STATE_IDLE = 0
STATE_RUNNING = 1
STATE_FAULTED = 2
STATE_MASK = 0x3
FAULT_MASK = 0x7 << 4
RESULT_SHIFT = 8
RESULT_MASK = 0xF << RESULT_SHIFT
PENDING = 1 << 12

# Commit results of cor_commit_e
COMMIT_OK = 0
COMMIT_RANGE = 1
COMMIT_LOAD = 2
COMMIT_DELAY = 3
COMMIT_STEP = 4
COMMIT_NF = 5
COMMIT_WINDOW_SIZE = 6
COMMIT_WINDOW_OVERLAP = 7
COMMIT_QUOTA = 8
COMMIT_BUSY = 9

# Instance windows and the voltage ring, far apart in the 40-bit space
WINDOW_BASE = 0x10_0000_0000
WINDOW_STRIDE = 0x100_0000
WINDOW_SIZE = 0x80_0000
RING_BASE = 0x20_0000_0000
ADDR_SPACE = 1 << 40
WINDOW_ALIGN = 4096

# Clocks allowed for a commit to be decided, and for the ring to start
DECIDE_CLOCKS = 4000
MODE_DECIDE_CLOCKS = 200
RING_START_CLOCKS = 1000

# The mode commit before the first sample is a mode change, after which the first 12 frames
# read history from before the stream and are flagged invalid
FIRST_HOP = channelizer.MIN_FIRST_HOP
STARTUP_INVALID = channelizer.INVALID_FRAMES

# Extra instance samples after the last whole block, so that the block count
# is the same whether or not readiness also waits for the closing SK window
TAIL_SAMPLES = 16


@dataclass
class Instance:
    """An instance configuration with the registers the model has no field for."""

    cfg: search.SearchConfig
    window_base: int
    window_size: int = WINDOW_SIZE
    pin_quota: int = 0
    token_rate: int = 0
    token_depth: int = 0
    dump_pre: int = 0
    dump_post: int = 0


@dataclass
class Pulse:
    """A dispersed pulse in frames.

    Attributes:
        frame: first frame of the pulse at the top of the band (u = 0).
        delay: pulse delay at u = 1, in frames.
        width: width in frames.
        snr: S/N of the pulse over the whole band at its own width.
    """

    frame: int
    delay: float
    width: int
    snr: float


def inst_reg(index, offset):
    return INST_BASE + INST_STRIDE * index + offset


def window_of(index):
    return WINDOW_BASE + WINDOW_STRIDE * index


def nsk_code(nsk):
    return search.SK_WINDOWS.index(nsk)


def register_values(inst):
    """Shadow register values of an instance configuration."""
    cfg = inst.cfg
    return [
        (NDM, cfg.ndm),
        (DM0, cfg.dm0),
        (DMSTEP, cfg.dm_step),
        (INTEG, cfg.nt | (cfg.nf << 16)),
        (NORM, cfg.norm_log2 | (nsk_code(cfg.nsk) << 4) | (int(cfg.sk_enable) << 8)
         | (int(cfg.zero_dm) << 9)),
        (SK_LOW, cfg.sk_low),
        (SK_HIGH, cfg.sk_high),
        (THRESH, cfg.snr_thresh | (cfg.dump_thresh << 16)),
        (BOXCAR, cfg.box_shift | (cfg.warmup << 8)),
        (SIFT, cfg.dm_tol | (cfg.time_tol << 8) | (cfg.width_tol << 16) | (cfg.block_quota << 24)),
        (WIN_BASE_LO, inst.window_base & 0xFFFFFFFF),
        (WIN_BASE_HI, inst.window_base >> 32),
        (WIN_SIZE_LO, inst.window_size & 0xFFFFFFFF),
        (WIN_SIZE_HI, inst.window_size >> 32),
        (PIN_QUOTA, inst.pin_quota),
        (TOKEN, inst.token_rate | (inst.token_depth << 16)),
        (DUMP_SPAN, inst.dump_pre | (inst.dump_post << 16)),
    ]


def windows_meet(base_a, size_a, base_b, size_b):
    """Whether two address windows share a byte."""
    return base_a < base_b + size_b and base_b < base_a + size_a


def admission_reason(index, inst, running, ring=None, nseg=0, modes=(M,), pinned=None):
    """First failing check of a commit of instance ``index``, in the order of the
    interface's Admission rules.

    The model gives the range, delay, step, N_f, size and load rules, and the window
    placement and pin quota rules are added here.

    Arguments:
        running: the instances in force, by index.
        ring: (low, high) of the enabled ring window, or None.
        nseg: NSEG in RING_SEG.
        modes: the channel counts that can be in force.
        pinned: segments each instance holds pinned now, by index.
    """
    pinned = pinned or {}
    cfg = inst.cfg
    first = search.commit_reason(cfg, modes[0])
    if first in (COMMIT_RANGE, COMMIT_DELAY, COMMIT_STEP):
        return first
    if any(channels % cfg.nf for channels in modes):
        return COMMIT_NF
    base, size = inst.window_base, inst.window_size
    if (base % WINDOW_ALIGN or base + size > ADDR_SPACE
            or any(size < search.window_bytes(channels // cfg.nf, cfg.ndm) for channels in modes)):
        return COMMIT_WINDOW_SIZE
    others = {key: other for key, other in running.items() if key != index}
    for other in others.values():
        if windows_meet(base, size, other.window_base, other.window_size):
            return COMMIT_WINDOW_OVERLAP
    if ring is not None and windows_meet(base, size, ring[0], ring[1] - ring[0]):
        return COMMIT_WINDOW_OVERLAP
    quota = max(inst.pin_quota, pinned.get(index, 0))
    quota += sum(max(other.pin_quota, pinned.get(key, 0)) for key, other in others.items())
    if quota > max(nseg - 2, 0):
        return COMMIT_QUOTA
    if search.load(cfg) + sum(search.load(other.cfg) for other in others.values()) > search.LOAD_LIMIT:
        return COMMIT_LOAD
    return COMMIT_OK


def write_instance(script, index, inst):
    script.log(f"instance {index} shadow configuration")
    for offset, value in register_values(inst):
        script.write(inst_reg(index, offset), value)


def commit(script, index, code, state=None):
    """Commit an instance and check the decision."""
    script.log(f"instance {index} commit, expecting result {code}")
    script.write(inst_reg(index, CMD), CMD_COMMIT)
    script.poll(inst_reg(index, STATE), 0, PENDING, DECIDE_CLOCKS)
    mask = RESULT_MASK | (STATE_MASK if state is not None else 0)
    value = (code << RESULT_SHIFT) | (state if state is not None else 0)
    script.expect(inst_reg(index, STATE), value, mask)


def channel_setup(config, table):
    """Script lines that load the mode, gains and delay table and commit them.

    No sample has arrived, so the change takes effect as soon as the commit
    is decided. The pending bit cannot tell a commit still being checked
    from one that has taken effect, so the script waits a fixed time, and
    the first instance commit waits behind the mode commit in any case.
    """
    script = io.Script()
    io.load_mode(script, config, commit=False)
    script.log("loading the delay table")
    script.write(DELAY_ADDR, 0)
    for value in table:
        script.write(DELAY_DATA, int(value))
    code = channelizer.size_code(config.M)
    script.write(io.CHAN_MODE, code | io.SWAP_COEF | io.SWAP_GAIN | SWAP_DELAY)
    script.write(io.CHAN_COMMIT, 1)
    script.add("wait_clocks", MODE_DECIDE_CLOCKS)
    script.expect(io.CHAN_STATUS, 0, io.STATUS_REFUSED)
    return script


def ring_setup(script, nseg, seg_log2=16):
    script.log(f"voltage ring of {nseg} segments")
    script.write(io.RING_BASE_LO, RING_BASE & 0xFFFFFFFF)
    script.write(io.RING_BASE_HI, RING_BASE >> 32)
    script.write(io.RING_SEG, seg_log2 | (nseg << 16))
    script.write(io.RING_CTRL, RING_ENABLE)
    script.poll(io.RING_STATUS, 1, 0x7, RING_START_CLOCKS)


def read_candidates(script, index, count):
    """Read and pop ``count`` candidates, tagged cand<i>_<k>_<word>."""
    script.log(f"reading {count} candidates of instance {index}")
    for k in range(count):
        for word in range(4):
            script.read(inst_reg(index, CAND_HEAD0 + 4 * word), f"cand{index}_{k}_{word}")
        script.write(inst_reg(index, CAND_POP), 1)


def read_counters(script, index):
    for name, offset in (("STATE", STATE), ("LOAD", LOAD), ("START_FRAME", START_FRAME),
                         ("CAND_LEVEL", CAND_LEVEL), ("EXCISED_COUNT", EXCISED_COUNT),
                         ("QUOTA_DROP_COUNT", QUOTA_DROP_COUNT),
                         ("QUEUE_DROP_COUNT", QUEUE_DROP_COUNT),
                         ("TRIG_REFUSED_COUNT", TRIG_REFUSED_COUNT),
                         ("BLOCK_COUNT", BLOCK_COUNT), ("DUMP_COUNT", DUMP_COUNT)):
        script.read(inst_reg(index, offset), f"inst{index}_{name}")


@dataclass
class DesignCandidate:
    sample: int
    dm: int
    width_log2: int
    snr: float
    peaks: int
    dm_extent: int
    words: tuple


def parse_candidates(regs, index, count):
    """Candidates read by read_candidates, as (list, missing tags)."""
    found = []
    for k in range(count):
        words = [regs.get(f"cand{index}_{k}_{word}") for word in range(4)]
        if None in words:
            return found, k
        found.append(DesignCandidate(
            words[0] | ((words[1] & 0xFFFF) << 32),
            words[2] & 0x7FF,
            (words[2] >> 11) & 0x7,
            ((words[2] >> 16) & 0xFFFF) / (1 << search.SNR_FRAC_BITS),
            words[3] & 0xFFFF,
            (words[3] >> 16) & 0xFFFF,
            tuple(words),
        ))
    return found, None


# Stimulus

def delay_table(m=M):
    return search.unit_table(m)


def channel_config(m=M):
    return io.channel_config(m)


def tone_amplitude(config, rho, sigma=NOISE_RMS):
    """Tone amplitude whose channel power is rho times the noise power of one channel.

    A tone at a channel centre gives |X| = A sum(h), and complex noise of
    sigma per part gives E|X|^2 = 2 sigma^2 sum(h^2), both before the FFT
    scaling, which cancels in the ratio.
    """
    taps = config.taps.astype(np.float64).ravel()
    variance = sigma * sigma + 1.0 / 12.0
    return np.sqrt(rho * 2.0 * variance * np.sum(taps * taps)) / abs(np.sum(taps))


def pulse_rise(pulse, m=M):
    """Channel power rise rho of a pulse of the given band S/N.

    An instance sample of N_t frames and N_f channels has mean over
    deviation sqrt(2 N_f N_t), so a pulse of w N_t frames over all M
    channels gives S/N = rho sqrt(2 w N_t M), whatever the instance.
    """
    return pulse.snr / np.sqrt(2.0 * pulse.width * m)


def pulse_onsets(pulse, table):
    """First frame of the pulse in every channelizer channel."""
    units = np.asarray(table, dtype=np.float64) / (1 << search.UFRAC_W)
    return pulse.frame + search.round_half_up(pulse.delay * units)


def samples_for_frames(frames, m=M):
    """Samples after the startup mode change whose last computed frame is number frames - 1."""
    return channelizer.TAPS * m + (frames - STARTUP_INVALID - 1) * channelizer.hop(m)


def frames_for_samples(samples, m=M):
    """Frames computed once ``samples`` samples have been accepted after the startup change."""
    if samples < channelizer.TAPS * m:
        return STARTUP_INVALID
    return STARTUP_INVALID + (samples - channelizer.TAPS * m) // channelizer.hop(m) + 1


def stream_draws(seed, m, count, pulses, sigma):
    """Noise and tone phases of both polarizations, in the order the stream draws them."""
    rng = np.random.default_rng(SEED_BASE + seed)
    draws = []
    for _ in range(2):
        noise = rng.normal(0.0, sigma, count) + 1j * rng.normal(0.0, sigma, count)
        phases = [rng.uniform(0.0, 2.0 * np.pi, m) for _ in pulses]
        draws.append((noise, phases))
    return draws


def stream_length(frames, m=M):
    count = samples_for_frames(frames, m)
    return count + (-count) % channelizer.BEAT_SAMPLES


def tone_span(pulse, onset, m=M):
    """Samples [first, last) in which a pulse's tone is on in a channel whose pulse starts at frame onset."""
    hop = channelizer.hop(m)
    centre = channelizer.TAPS * m // 2 - hop // 2
    first = (int(onset) - STARTUP_INVALID) * hop + centre
    return first, first + pulse.width * hop


def add_tones(value, config, table, pulse, phases, amplitude, offset=0):
    """Add a pulse's tones to samples offset, offset + 1, ... of a stream."""
    m = config.M
    onsets = pulse_onsets(pulse, table)
    for k in range(m):
        first, last = tone_span(pulse, onsets[k], m)
        first = max(first - offset, 0)
        last = min(last - offset, value.shape[0])
        if first >= last:
            continue
        span = np.arange(first + offset, last + offset)
        value[first:last] += amplitude * np.exp(1j * (2.0 * np.pi * k * span / m + phases[k]))


def adc_stream(seed, config, table, pulses, frames, sigma=NOISE_RMS, gains=None):
    """Noise with dispersed pulses for ``frames`` frames of both polarizations.

    Channel k of a pulse is a tone at the channel centre, switched on for
    the samples that frame k's filter window centres on, so the channel
    power of frames onset to onset + width - 1 rises by rho for a steady
    tone. gains scales each pulse's amplitude (1 when None). Frames are
    numbered as the design numbers them, from the first invalid frame.
    """
    m = config.M
    count = stream_length(frames, m)
    gains = [1.0] * len(pulses) if gains is None else gains
    streams = []
    for noise, phases in stream_draws(seed, m, count, pulses, sigma):
        value = noise
        for pulse, phase, gain in zip(pulses, phases, gains):
            amplitude = gain * tone_amplitude(config, pulse_rise(pulse, m), sigma)
            add_tones(value, config, table, pulse, phase, amplitude)
        real = np.clip(np.rint(value.real), -128, 127)
        imag = np.clip(np.rint(value.imag), -128, 127)
        streams.append(real + 1j * imag)
    return streams[0], streams[1]


def matched_snr(config, table, pulse, phases, amplitude, sigma=NOISE_RMS):
    """S/N that a matched filter at the pulse's exact DM and width sees in the channel power.

    The pulse alone is filtered in double precision and transformed with
    numpy.fft, its Stokes I rise is summed over the frames onset to
    onset + width - 1 of every channel, and the sum is divided by the
    deviation of one channel's Stokes I in noise, sqrt(2) P, times
    sqrt(width M), with P = 2 sigma^2 sum(h^2) for complex noise of sigma
    per part after rounding.
    """
    m = config.M
    hop = channelizer.hop(m)
    taps = config.taps.astype(np.float64)
    onsets = np.asarray(pulse_onsets(pulse, table), dtype=np.int64)
    first_frame = int(onsets.min())
    last_frame = int(onsets.max()) + pulse.width
    offset = (first_frame - STARTUP_INVALID) * hop
    length = (last_frame - first_frame) * hop + channelizer.TAPS * m
    rise = np.zeros((last_frame - first_frame, m))
    for phase in phases:
        value = np.zeros(length, dtype=np.complex128)
        add_tones(value, config, table, pulse, phase, amplitude, offset)
        for index in range(last_frame - first_frame):
            window = value[index * hop:index * hop + channelizer.TAPS * m].reshape(channelizer.TAPS, m)
            rise[index] += np.abs(np.fft.fft((taps * window).sum(axis=0))) ** 2
    frame = np.arange(last_frame - first_frame)[:, None] + first_frame
    inside = (frame >= onsets[None, :]) & (frame < onsets[None, :] + pulse.width)
    variance = sigma * sigma + 1.0 / 12.0
    power = 2.0 * variance * np.sum(taps * taps)
    return rise[inside].sum() / (np.sqrt(2.0) * power * np.sqrt(pulse.width * m))


def matched_gains(seed, config, table, pulses, frames, sigma=NOISE_RMS):
    """Amplitude gains that inject every pulse at its S/N as a matched filter sees it."""
    m = config.M
    draws = stream_draws(seed, m, stream_length(frames, m), pulses, sigma)
    gains = []
    for number, pulse in enumerate(pulses):
        amplitude = tone_amplitude(config, pulse_rise(pulse, m), sigma)
        snr = matched_snr(config, table, pulse, [draws[pol][1][number] for pol in range(2)], amplitude,
                          sigma)
        gains.append(float(np.sqrt(pulse.snr / snr)))
    return gains


def stream_frames(blocks, nt, start_frame=0):
    """Frames that give an instance ``blocks`` searchable blocks, with the tail."""
    return start_frame + (search.BLOCK * (blocks + 1) + TAIL_SAMPLES) * nt


def frame_end_beat(frame, m=M):
    """ADC beats accepted when frame ``frame`` has its last sample."""
    return -(-samples_for_frames(frame + 1, m) // channelizer.BEAT_SAMPLES)


def ready_beats(cfg, start_frame, blocks, m=M, tile=True):
    """Beat at which each block's last needed sample has entered, at its row tile's end."""
    result = []
    for block in range(blocks):
        last = search.BLOCK * block + search.BLOCK - 1 + search.delay_max(cfg)
        if tile:
            last = (last // search.TILE + 1) * search.TILE - 1
        result.append(frame_end_beat(start_frame + last * cfg.nt + cfg.nt - 1, m))
    return result


def check_block_rate(verdict, regs, insts, frames, m, points, allowed, waits, read_clocks, skip=()):
    """BLOCK_COUNT at every checkpoint against the blocks ready, and the final count.

    A block must be counted once its readiness lies the instance's allowed clocks in the
    past, and no block may be counted before its last sample has entered, read_clocks
    before the count is read.
    """
    for index, inst in enumerate(insts):
        if index in skip:
            continue
        cfg = inst.cfg
        start = regs.get(f"inst{index}_START_FRAME", 0)
        blocks = expected_blocks(frames, cfg, start)
        lower = ready_beats(cfg, start, blocks + 4, m)
        upper = ready_beats(cfg, start, blocks + 4, m, tile=False)
        worst = 0
        for point in points:
            clock = regs.get(f"{point}_clock")
            beats = regs.get(f"{point}_beats")
            count = regs.get(f"{point}_inst{index}")
            if None in (clock, beats, count):
                verdict.check(False, f"instance {index} {point}: block count read missing")
                continue

            # Clock at which a beat entered, from the beat count at the mark
            def entered(beat):
                return clock - (beats - beat)

            least = sum(1 for beat in lower if entered(beat) + allowed[index] <= clock)
            most = sum(1 for beat in upper if entered(beat) <= clock + read_clocks)
            verdict.check(least <= count <= most,
                          f"instance {index} at {point} (clock {clock}): BLOCK_COUNT {count}, "
                          f"expected {least} to {most}")
            if count < len(lower) and entered(lower[count]) <= clock:
                worst = max(worst, clock - entered(lower[count]))
        verdict.info(f"instance {index}: oldest uncounted ready block waited {worst} clocks at a "
                     f"checkpoint, {allowed[index]} allowed (scheduler model's longest wait "
                     f"{waits[index]:.0f})")
        count = regs.get(f"inst{index}_BLOCK_COUNT")
        verdict.check(count == blocks, f"instance {index}: final BLOCK_COUNT {count}, expected {blocks}")


def expected_blocks(total_frames, cfg, start_frame):
    """Blocks an instance searches in a stream of total_frames frames from start_frame.

    With SK enabled a block also waits for the SK window of its last
    sample to close.
    """
    samples = (total_frames - start_frame) // cfg.nt
    ready = samples
    if cfg.sk_enable:
        ready = samples // cfg.nsk * cfg.nsk
    return max((ready - search.BLOCK - search.delay_max(cfg)) // search.BLOCK + 1, 0)


def pulse_trial(pulse, cfg):
    """DM trial of a pulse in an instance's grid (fractional)."""
    bottom = pulse.delay / cfg.nt * (1 << search.DELAY_FRAC_BITS)
    return (bottom - cfg.dm0) / cfg.dm_step


def pulse_sample(pulse, cfg, start_frame):
    """Instance sample of the pulse's last frame at the top of the band."""
    return (pulse.frame + pulse.width - 1 - start_frame) // cfg.nt


# Model runs

def model_frames(seed, config, table, pulses, frames, gains=None):
    """Channelizer frames of the stimulus, and its beats."""
    x, y = adc_stream(seed, config, table, pulses, frames, gains=gains)
    beats = channelizer.make_beats(x, y)
    change = channelizer.ModeChange(0, config, FIRST_HOP)
    result = channelizer.run_stream(beats, config, [change])
    return result.frames, beats


def channel_values(frames, start_frame):
    """(F, 2, M) channel values and (F,) flags of the frames from start_frame on."""
    chosen = frames[start_frame:]
    empty = np.zeros((2, chosen[0].M), dtype=np.complex128)
    chan = np.stack([empty if frame.chan18_double is None else frame.chan18_double
                     for frame in chosen])
    invalid = np.array([bool(frame.flags["invalid"]) or bool(frame.flags["gap"])
                        for frame in chosen])
    return chan, invalid


def normalized_samples(frames, cfg):
    """Integer normalized samples s_c(t) of one stream's frames, and its excised count."""
    chan = np.stack([np.zeros((2, frame.M)) if frame.chan18_double is None else frame.chan18_double
                     for frame in frames])
    invalid = np.array([bool(frame.flags["invalid"]) or bool(frame.flags["gap"]) for frame in frames])
    samples, excise = search.integrate(search.stokes_i_int(chan), invalid, cfg.nf, cfg.nt)
    out, _ = search.normalize(samples, excise, cfg.norm_log2, integer=True)
    return out, int(excise.sum())


def model_excised(frames, start_frame, cfg):
    """Instance samples holding an invalid or gap frame, as EXCISED_COUNT counts them."""
    _, invalid = channel_values(frames, start_frame)
    count = invalid.shape[0] // cfg.nt
    return int(invalid[:count * cfg.nt].reshape(count, cfg.nt).any(axis=1).sum())


def sk_result(frames, start_frame, cfg):
    """SK windows of an instance stream, over its whole samples."""
    chan, invalid = channel_values(frames, start_frame)
    samples, excise = search.integrate(search.stokes_i_int(chan), invalid, cfg.nf, cfg.nt)
    return kurtosis.sk_windows(samples, excise, cfg, cfg.sk_low, cfg.sk_high, enable=cfg.sk_enable)


def model_search(frames, start_frame, cfg, table, integer, blocks=None):
    """Search one instance's stream in the model.

    Returns:
        (events, rows, result, blocks): the boxcar events, the (S/N, sample)
        arrays of every block, the Sifter result and the blocks searched.
    """
    chan, invalid = channel_values(frames, start_frame)
    power = search.stokes_i_int(chan) if integer else search.stokes_i_scaled(chan)
    samples, excise = search.integrate(power, invalid, cfg.nf, cfg.nt)
    out, _ = search.normalize(samples, excise, cfg.norm_log2, integer=integer, zero_dm=cfg.zero_dm)
    flagged = None
    if cfg.sk_enable:
        flags = sk_result(frames, start_frame, cfg).flags
        flagged = kurtosis.flagged_samples(flags, cfg.nsk, out.shape[0])
    delay = search.delays(cfg, table)
    count = (out.shape[0] - int(delay.max())) // search.BLOCK
    if blocks is not None:
        count = min(count, blocks)
    state = search.boxcar_state(cfg.ndm, integer=integer)
    events = []
    rows = []
    for block in range(count):
        series = search.dedisperse(out, delay, block, sk_zero=flagged)
        block_events, snr, place = search.boxcar_block(series, block, cfg, state, integer=integer)
        events.extend(block_events)
        rows.append((snr, place))
    sifter = search.Sifter(cfg, integer=integer)
    result = sifter.run(events)
    return events, rows, result, count


def pulse_rows(pulse, cfg, start):
    """Rows of 64 samples whose boxcar outputs can hold the pulse's peak.

    The rows span half the pulse width either side of the pulse's last
    sample, so that the design and the model are measured over the same
    rows and the rows of two pulses never meet.
    """
    end = pulse_sample(pulse, cfg, start)
    half = max(1, pulse.width // cfg.nt // 2)
    return range((end - half) // search.ROW, (end + half) // search.ROW + 1)


def float_best(rows, chosen):
    """Largest float S/N over every trial and width of the chosen rows, as (snr, dm, sample, width_log2)."""
    best = None
    for row in chosen:
        snr, place = rows[row // search.ROWS]
        part = snr[:, row % search.ROWS, :]
        index = np.unravel_index(int(np.argmax(part)), part.shape)
        value = float(part[index])
        if best is None or value > best[0]:
            best = (value, int(index[0]), int(place[index[0], row % search.ROWS, index[1]]), int(index[1]))
    return best


def candidate_snr(candidate, integer):
    return candidate.snr / (1 << search.SNR_FRAC_BITS) if integer else candidate.snr


def match(design, model, integer=True, snr_tol=0.05):
    """Problems between a design candidate and a model candidate, empty when they agree.

    Tolerances: DM within one trial, time within the best peak's width,
    width within a factor 2 and S/N within snr_tol.
    """
    problems = []
    width = 1 << max(design.width_log2, model.width_log2)
    expected_snr = candidate_snr(model, integer)
    if abs(design.dm - model.dm) > 1:
        problems.append(f"DM {design.dm}, model {model.dm}")
    if abs(design.sample - model.sample) > width:
        problems.append(f"t {design.sample}, model {model.sample}")
    if abs(design.width_log2 - model.width_log2) > 1:
        problems.append(f"width {1 << design.width_log2}, model {1 << model.width_log2}")
    if abs(design.snr - expected_snr) > snr_tol * expected_snr:
        problems.append(f"S/N {design.snr:.2f}, model {expected_snr:.2f}")
    return problems


def describe(candidate, integer=True):
    snr = candidate_snr(candidate, integer) if not isinstance(candidate, DesignCandidate) \
        else candidate.snr
    return (f"t {candidate.sample} DM {candidate.dm} w {1 << candidate.width_log2} "
            f"S/N {snr:.2f}")


def near_peaks(candidate, snr_tol):
    """Peaks of a model candidate's cluster, other than its best, within snr_tol of its S/N."""
    best = (candidate.sample, candidate.dm, candidate.width_log2)
    return [peak for peak in getattr(candidate, "members", ())
            if peak.snr >= candidate.snr * (1.0 - snr_tol)
            and (peak.sample, peak.dm, peak.width_log2) != best]


def match_sets(verdict, label, found, expected, threshold, snr_tol=0.05):
    """Match candidates in any order, each within the tolerances of match().

    A candidate whose S/N lies within snr_tol of the threshold may be missing
    or extra, because the S/N tolerance allows it on either side.
    """
    margin = threshold * (1.0 + snr_tol)
    left = list(found)
    unmatched = []
    for want in expected:
        hits = [got for got in left if not match(got, want)]
        if hits:
            left.remove(hits[0])
            verdict.check(True, f"{label}: {describe(hits[0])} matches model {describe(want)}")
        else:
            unmatched.append(want)

    # The S/N may differ from the model by snr_tol, so the design's best peak of a cluster may
    # be another of its peaks within that tolerance, at another trial and sample. These are
    # tried only after every plain match, so they take no candidate that a plain match needs.
    for want in unmatched:
        pairs = [(got, peak) for peak in near_peaks(want, snr_tol) for got in left if not match(got, peak)]
        snr = candidate_snr(want, True)
        if pairs:
            got, peak = pairs[0]
            left.remove(got)
            verdict.check(True, f"{label}: {describe(got)} matches model {describe(want)} through its "
                          f"peak {describe(peak)} of S/N within {100 * snr_tol:.0f}%")
        elif snr < margin:
            verdict.info(f"{label}: model {describe(want)} lies within the S/N tolerance "
                         f"of the threshold and was not found")
        else:
            near = [f"{describe(got)} ({'; '.join(match(got, want))})" for got in left]
            verdict.check(False, f"{label}: model {describe(want)} missing, "
                          f"unmatched design candidates: {near}")
    for got in left:
        if got.snr < margin:
            verdict.info(f"{label}: extra {describe(got)} within the S/N tolerance of "
                         f"the threshold")
        else:
            verdict.check(False, f"{label}: extra candidate {describe(got)}")
