"""Files shared by the top-level testbench and its gen and check scripts."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model"))

from cor_model import channelizer, checker  # noqa: E402

# Name of the checks of a verdict before its first section
UNNAMED_CHECK = "unnamed"

# Register addresses
ID = 0x000
VERSION = 0x004
CAPS = 0x008
SCRATCH = 0x00C
CHAN_MODE = 0x010
CHAN_SCALE = 0x014
CHAN_SHIFT = 0x018
CHAN_COMMIT = 0x01C
CHAN_STATUS = 0x020
CHAN_ACTIVE = 0x024
COEF_ADDR = 0x030
COEF_DATA = 0x034
GAIN_ADDR = 0x038
GAIN_DATA = 0x03C
RING_BASE_LO = 0x050
RING_BASE_HI = 0x054
RING_SEG = 0x058
RING_CTRL = 0x05C
RING_STATUS = 0x060
RING_SLOT = 0x064
GAP_COUNT = 0x080
ONEPOL_COUNT = 0x084
GAP_EXP_LO = 0x088
GAP_EXP_HI = 0x08C
GAP_SEEN_LO = 0x090
GAP_SEEN_HI = 0x094
PFB_SAT_COUNT = 0x098
FFT_SAT_FLAGS = 0x09C
REQ_SAT_COUNT = 0x0A0
FRAME_DROP_COUNT = 0x0A4
FRAME_COUNT = 0x0A8
RING_DROP_COUNT = 0x0AC
IRQ_STATUS = 0x0C0
IRQ_ENABLE = 0x0C4

ID_VALUE = 0x43465242
SWAP_COEF = 1 << 8
SWAP_GAIN = 1 << 9
STATUS_PENDING = 1 << 0
STATUS_REFUSED = 1 << 1
STATUS_REASON_SHIFT = 4
STATUS_REASON_MASK = 0xF << STATUS_REASON_SHIFT

# Clocks allowed for a commit to land while no sample flows
COMMIT_CLOCKS = 20000


class Script:
    """Command script run by the harness, one command a line."""

    def __init__(self):
        self.lines = []

    def add(self, *words):
        self.lines.append(" ".join(str(word) for word in words))

    def log(self, text):
        self.add("log", text)

    def write(self, addr, data):
        self.add("write", f"{addr:x}", f"{data & 0xFFFFFFFF:x}")

    def read(self, addr, tag):
        self.add("read", f"{addr:x}", tag)

    def expect(self, addr, value, mask=0xFFFFFFFF):
        self.add("expect", f"{addr:x}", f"{value:x}", f"{mask:x}")

    def poll(self, addr, value, mask, clocks):
        self.add("poll", f"{addr:x}", f"{value:x}", f"{mask:x}", clocks)

    def save(self, outdir):
        with open(os.path.join(outdir, "script.txt"), "w", encoding="ascii") as handle:
            handle.write("\n".join(self.lines) + "\n")


def load_mode(script, config, swap_gain=True, commit=True, load_gains=True):
    """Write a channelizer mode and its tables, then commit with the banks swapped."""
    code = channelizer.size_code(config.M)
    mode = code | SWAP_COEF | (SWAP_GAIN if swap_gain else 0)
    script.log(f"loading mode M = {config.M}")
    script.write(CHAN_MODE, mode)
    script.write(CHAN_SCALE, config.fft_scale)
    script.write(CHAN_SHIFT, config.pfb_shift | (config.req_shift << 8))
    script.write(COEF_ADDR, 0)
    for value in config.coef18:
        script.write(COEF_DATA, int(value) & 0x3FFFF)
    if swap_gain and load_gains:
        load_gains_only(script, config)
    if commit:
        script.log(f"committing mode M = {config.M}")
        script.write(CHAN_COMMIT, 1)


def load_gains_only(script, config):
    """Write the gain table into the shadow bank."""
    script.write(GAIN_ADDR, 0)
    for value in config.gains:
        script.write(GAIN_DATA, int(value))


def beat_words(data):
    """Pack (N, 3) integer-valued complex samples into one 48-bit word a beat, sample 0 lowest."""
    data = np.asarray(data, dtype=np.complex128)
    real = np.rint(data.real).astype(np.int64) & 0xFF
    imag = np.rint(data.imag).astype(np.int64) & 0xFF
    shifts = 16 * np.arange(data.shape[1], dtype=np.int64)
    return np.bitwise_or.reduce((real | imag << 8) << shifts, axis=1)


def write_beats(path, beats):
    """Write an ADC beat file, one clock a line (see cor_tb_adc_source)."""
    x_words = beat_words(beats.x_data).tolist()
    y_words = beat_words(beats.y_data).tolist()
    x_valid = [int(value) for value in beats.x_valid]
    y_valid = [int(value) for value in beats.y_valid]
    x_count = [int(value) & channelizer.COUNT_MASK for value in beats.x_count]
    y_count = [int(value) & channelizer.COUNT_MASK for value in beats.y_count]
    lines = [f"{a:x} {b:x} {c:x} {d:x} {e:x} {f:x}\n"
             for a, b, c, d, e, f in zip(x_valid, y_valid, x_count, y_count, x_words, y_words)]
    with open(path, "w", encoding="ascii") as handle:
        handle.write("".join(lines) or "\n")


def read_adc_beats(path):
    """Read an ADC beat file of write_beats back as Beats, for a check that models the stimulus."""
    with open(path, encoding="ascii") as handle:
        rows = [line.split() for line in handle if line.strip()]
    if any(len(row) != 6 for row in rows):
        raise ValueError(f"{path}: expected six fields a line")
    columns = [[int(row[index], 16) for row in rows] for index in range(6)]

    def samples(words):
        words = np.array(words, dtype=np.int64)
        parts = []
        for k in range(channelizer.BEAT_SAMPLES):
            real = (words >> (16 * k)) & 0xFF
            imag = (words >> (16 * k + 8)) & 0xFF
            parts.append((real - ((real & 0x80) << 1)) + 1j * (imag - ((imag & 0x80) << 1)))
        return np.stack(parts, axis=1).astype(np.complex128)

    return channelizer.Beats(np.array(columns[0], dtype=bool), np.array(columns[1], dtype=bool),
                             np.array(columns[2], dtype=object), np.array(columns[3], dtype=object),
                             samples(columns[4]), samples(columns[5]))


def cut_beats(beats, count):
    """The first ``count`` clocks of a beat sequence."""
    return channelizer.Beats(*(array[:count] for array in (beats.x_valid, beats.y_valid,
                                                           beats.x_count, beats.y_count,
                                                           beats.x_data, beats.y_data)))


def random_samples(rng, count, rms):
    """Complex Gaussian int8 samples with a given rms per part."""
    real = np.clip(np.rint(rng.normal(0.0, rms, count)), -128, 127)
    imag = np.clip(np.rint(rng.normal(0.0, rms, count)), -128, 127)
    return real + 1j * imag


def tone_samples(count, cycles_per_sample, amplitude, phase=0.0):
    """Complex int8 tone, rounded and clamped."""
    n = np.arange(count)
    value = amplitude * np.exp(2j * np.pi * cycles_per_sample * n + 1j * phase)
    return np.clip(np.rint(value.real), -128, 127) + 1j * np.clip(np.rint(value.imag), -128, 127)


def stream_clocks(config, frames):
    """Beats for the first ``frames`` frames of a mode started from empty history."""
    return (channelizer.WINDOW_HOPS + frames - 1) * channelizer.hop_beats(config.M)


def read_regs(outdir):
    """Registers and statistics logged by the harness, as a dict of ints."""
    values = {}
    path = os.path.join(outdir, "regs_out.txt")
    with open(path, encoding="ascii") as handle:
        for line in handle:
            fields = line.split()
            if len(fields) != 2:
                continue
            name, value = fields
            values[name] = int(value, 16) if not name.startswith(("mem_", "chan_", "dump_")) \
                else int(value)
    return values


def read_memory(path, beat_bytes):
    """Memory dump lines 'address data' as a dict of beat address to bytes."""
    beats = {}
    with open(path, encoding="ascii") as handle:
        for line in handle:
            fields = line.split()
            if len(fields) == 2:
                beats[int(fields[0], 16)] = int(fields[1], 16).to_bytes(beat_bytes, "little")
    return beats


def read_fft(path, M):
    """Frames of the FFT probe as a dict of frame number to (2, M) complex values."""
    frames = {}
    current = None
    values = []
    with open(path, encoding="ascii") as handle:
        for line in handle:
            fields = [int(word) for word in line.split()]
            if len(fields) != 3 + 16:
                continue
            number, sof, eof = fields[:3]
            lanes = np.array(fields[3:]).reshape(4, 4)
            if sof:
                current = number
                values = []
            values.append(lanes)
            if eof and current == number:
                block = np.stack(values)
                if block.shape[0] == M // 4:
                    x = (block[:, :, 0] + 1j * block[:, :, 1]).reshape(-1)
                    y = (block[:, :, 2] + 1j * block[:, :, 3]).reshape(-1)
                    frames[number] = np.stack([x, y])
                current = None
    return frames


def received_frames(outdir):
    """Frames recorded on the channel stream and the count of trailing beats."""
    tdata, tlast, tuser = checker.read_beats(os.path.join(outdir, "chan.txt"))
    return checker.parse_chan_stream(tdata, tlast, tuser)


class Verdict:
    """Collects check failures by check name and prints progress as a check runs."""

    def __init__(self, name):
        self.name = name
        self.errors = []
        self.failed = {}
        self.group = UNNAMED_CHECK

    def section(self, check):
        """Name the checks that follow, until the next section."""
        self.group = check

    def info(self, text):
        print(f"{self.name}: {text}", flush=True)

    def check(self, condition, text, name=None):
        if condition:
            print(f"{self.name}: ok, {text}", flush=True)
        else:
            print(f"{self.name}: FAIL, {text}", flush=True)
            self.errors.append(text)
            self.count(name, 1)

    def extend(self, errors, limit=20, name=None):
        for error in errors[:limit]:
            print(f"{self.name}: FAIL, {error}", flush=True)
        if len(errors) > limit:
            print(f"{self.name}: ... {len(errors) - limit} more", flush=True)
        self.errors.extend(errors)
        self.count(name, len(errors))

    def count(self, name, failures):
        if failures:
            check = name or self.group
            self.failed[check] = self.failed.get(check, 0) + failures

    def finish(self):
        # Print one line per failed check name for the test runner, which
        # matches them against the known failure list
        if self.errors:
            self.count(UNNAMED_CHECK, len(self.errors) - sum(self.failed.values()))
            for check, failures in self.failed.items():
                print(f"{self.name}: check failed: {check} ({failures})", flush=True)
            print(f"{self.name}: {len(self.errors)} checks failed", flush=True)
            sys.exit(1)
        print(f"{self.name}: every check passed", flush=True)
        sys.exit(0)


def full_scale(M, radix3_shift=2):
    """CHAN_SCALE with every active radix-2 stage halving and the radix-3 stage shifted."""
    n = int(np.log2(M // 3)) if M % 3 == 0 else int(np.log2(M))
    value = sum(1 << (2 + s) for s in range(12 - n, 12))
    if M % 3 == 0:
        value |= radix3_shift
    return value


def channel_config(M, pfb_shift=7, fft_scale=None, req_shift=0, gain=256):
    """Channelizer of M channels with the model's prototype and a uniform gain."""
    from cor_model import prototype

    coef18, _ = prototype.design(M)
    scale = full_scale(M) if fft_scale is None else fft_scale
    gains = np.full(M, gain, dtype=np.int64)
    return channelizer.Channelizer(M, coef18, gains, pfb_shift, scale, req_shift)


def fit_gain(config, x, y, peak=100):
    """Channelizer with the gain and REQ_SHIFT that put frame 0's largest output near ``peak``."""
    frame = config.frame(x, y, 0)
    largest = float(np.max(np.abs(np.concatenate([frame.chan18_double.real.ravel(),
                                                   frame.chan18_double.imag.ravel()]))))
    req_shift = 0
    while req_shift < 15 and peak * 2 ** (9 + req_shift) / largest <= 65535:
        req_shift += 1
    gain = int(min(max(round(peak * 2 ** (8 + req_shift) / largest), 1), 65535))
    return channelizer.Channelizer(config.M, config.coef18, np.full(config.M, gain),
                                   config.pfb_shift, config.fft_scale, req_shift)


def noise_stream(M, frames, rng):
    """Gaussian noise (20 LSB rms per part) for ``frames`` frames of an M-channel mode.

    Returns the mode fitted by ``fit_gain`` to the noise and the noise as beats.
    """
    config = channel_config(M)
    count = 3 * stream_clocks(config, frames)
    x = random_samples(rng, count, 20.0)
    y = random_samples(rng, count, 20.0)
    config = fit_gain(config, x, y, peak=100)
    return config, channelizer.make_beats(x, y)


def relax_scale(config, x, y, frames=1, headroom=0.8):
    """Channelizer with the first active radix-2 stage unscaled, if the model shows room for it.

    Leaving one stage unscaled doubles the channel values, so the 18-bit
    range is used better and rounding weighs less against the signal.
    """
    n = int(np.log2(config.M // 3)) if config.M % 3 == 0 else int(np.log2(config.M))
    relaxed = config.fft_scale & ~(1 << (2 + 12 - n))
    trial = channelizer.Channelizer(config.M, config.coef18, config.gains, config.pfb_shift,
                                    relaxed, config.req_shift)
    for m in range(frames):
        frame = trial.frame(x, y, m)
        peak = max(np.abs(frame.chan18_double.real).max(), np.abs(frame.chan18_double.imag).max())
        if frame.flags["fft_sat"] is not False or peak > headroom * (1 << 17):
            return config
    return trial


def load_script(test, name):
    """Import another test's gen or check script under a name of its own."""
    import importlib.util

    path = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", test,
                        f"{name}.py")
    spec = importlib.util.spec_from_file_location(f"{test}_{name}", path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


# The first commit after reset lands at once, before any sample, and is a mode change
# like any other: its first frame starts at the end of hop 3 and the 12 frames from there,
# which read history from before the stream, are invalid.
STARTUP_HOP = channelizer.MIN_FIRST_HOP
STARTUP_INVALID = channelizer.INVALID_FRAMES


def reset_config():
    """The mode in force after reset (M = 256), which never sees a sample here."""
    M = channelizer.SIZES[0]
    return channelizer.Channelizer(M, np.zeros(6 * M, dtype=np.int64))


def startup_changes(config, later=()):
    """Mode changes of a run whose first commit lands before any sample."""
    return [channelizer.ModeChange(0, config, STARTUP_HOP)] + list(later)


def model_stream(beats, config, later=(), compute=True):
    """run_stream of a run that starts with a commit of ``config`` before any sample."""
    return channelizer.run_stream(beats, reset_config(), startup_changes(config, later), compute)


def valid_frames(frames):
    """Model frames that carry content."""
    return [frame for frame in frames if frame.chan8 is not None]


def pfb_sat_floor(result):
    """PFB_SAT_COUNT of the frames with content, a floor when invalid frames read old history."""
    return sum(frame.counts.get("pfb_sat") or 0 for frame in valid_frames(result.frames))


def fit_rms(config, x, y, rms):
    """Channelizer with the gain and REQ_SHIFT that put frame 0's output at ``rms`` a part."""
    frame = config.frame(x, y, 0)
    level = float(np.sqrt(np.mean(np.abs(frame.chan18_double) ** 2) / 2))
    req_shift = 0
    while req_shift < 15 and rms * 2 ** (9 + req_shift) / level <= 65535:
        req_shift += 1
    gain = int(min(max(round(rms * 2 ** (8 + req_shift) / level), 1), 65535))
    return channelizer.Channelizer(config.M, config.coef18, np.full(config.M, gain),
                                   config.pfb_shift, config.fft_scale, req_shift)
