"""Search path model."""

from dataclasses import dataclass, field

import numpy as np

from .fixed import round_half_up, saturate

NUM_INST = 4
DETECT_SHIFT = 12
POW_W = 32
NORM_SCALE = 16
SAMPLE_W = 8
ACC_W = 20
BOX_W = 16
SNR_FRAC_BITS = 8
SNR_W = 16
LANES = 64
BLOCK = 256
ROW = 64
ROWS = BLOCK // ROW
PART = 16
TILE = 16
RING_SAMPLES = 16384
RING_TILES = RING_SAMPLES // TILE
BEAT_BYTES = 64
PAGE_BYTES = 4096
MAX_BURST_BEATS = 64
RECORD_BYTES = 320
DELAY_FRAC_BITS = 8
UFRAC_W = 16
MAX_DELAY = 4096
MAX_STEP = 8 << DELAY_FRAC_BITS
MAX_NDM = 2048
MAX_NT = 256
MAX_NF = 16
SK_WINDOWS = (256, 512, 1024)
SK_FLAG_WINDOWS = 64
MAX_BOX_LOG2 = 7
WIDTHS = tuple(1 << n for n in range(MAX_BOX_LOG2 + 1))
HISTORY = WIDTHS[-1] - 1
MAX_CLUSTERS = 16
QUEUE_DEPTH = 256
CHANNEL_BLOCK = 32
COMPUTE_CLOCKS = 128
FETCH_CLOCKS = 9
SHORTEST_BLOCK = 64
LOAD_SHIFT = 10
ENGINE_LOAD = 1 << 24
LOAD_LIMIT = 15099494
CREDIT_LIMIT = 1 << 20

# Commit codes of cor_commit_e
COMMIT_OK = 0
COMMIT_RANGE = 1
COMMIT_LOAD = 2
COMMIT_DELAY = 3
COMMIT_STEP = 4
COMMIT_NF = 5
COMMIT_WINDOW_SIZE = 6

# Boxcar event kinds
PEAK = "peak"
DM_END = "dm_end"
BLOCK_END = "block_end"


def ceil_div(numerator, denominator):
    """Integer ceiling of a non-negative ratio."""
    return -(-int(numerator) // int(denominator))


@dataclass
class SearchConfig:
    """One instance's search configuration, in register units.

    The names follow cor_inst_cfg_t. Thresholds are u8.8 codes, DM0 and
    DMSTEP are samples x 2^8, nsk is the SK window in samples, and the SK
    bounds are register codes with 12 fraction bits.
    norm_log2 is k_n. box_stat_log2 is the boxcar statistics time constant
    in blocks, which the specification leaves open.
    """

    ndm: int = 64
    dm0: int = 0
    dm_step: int = 256
    nt: int = 1
    nf: int = 1
    nsk: int = 256
    norm_log2: int = 8
    sk_enable: bool = False
    sk_low: int = 0
    sk_high: int = 0xFFFF
    zero_dm: bool = False
    snr_thresh: int = 6 << SNR_FRAC_BITS
    dump_thresh: int = 0xFFFF
    box_shift: int = 0
    warmup: int = 2
    dm_tol: int = 2
    time_tol: int = 4
    width_tol: int = 1
    block_quota: int = 16
    box_stat_log2: int = 3

    def channels(self, M):
        """Instance channels C = M / N_f."""
        if M % self.nf:
            raise ValueError(f"N_f {self.nf} does not divide M {M}")
        return M // self.nf


# Detector and integrator

def stokes_i(chan):
    """Exact total power |X|^2 + |Y|^2 of (..., 2, M) complex channel values."""
    chan = np.asarray(chan)
    return (np.abs(chan) ** 2).sum(axis=-2)


def stokes_i_scaled(chan):
    """Total power scaled by 2^-DETECT_SHIFT, in double precision."""
    return stokes_i(chan) * 2.0 ** -DETECT_SHIFT


def stokes_i_int(chan):
    """Nominal integer power of 18-bit channel values.

    Every square is exact and the cell is truncated after the 2^-12 scale.
    The truncated squarers of the design may differ from this by their own
    error budget, so the value is nominal, not bit-exact.
    """
    chan = np.asarray(chan)
    real = np.rint(chan.real).astype(np.int64)
    imag = np.rint(chan.imag).astype(np.int64)
    cell = (real * real + imag * imag).sum(axis=-2)
    return cell >> DETECT_SHIFT


def integrate(power, invalid, nf, nt):
    """Instance samples of a stream from its per-frame channel power.

    Arguments:
        power: (F, M) power of frames F0, F0 + 1, ... of the stream.
        invalid: (F,) booleans, frame flagged invalid or gap.
        nf, nt: channel and frame summation.

    Returns:
        (samples, excise): (T, C) sums I_c(t) for the T whole samples, and
        (T,) booleans marking samples that hold a flagged frame. Integer
        input is summed exactly and saturated to 32 unsigned bits.
    """
    power = np.asarray(power)
    invalid = np.asarray(invalid, dtype=bool)
    frames, M = power.shape
    if M % nf:
        raise ValueError(f"N_f {nf} does not divide M {M}")
    count = frames // nt
    cells = power[:count * nt].reshape(count, nt, M // nf, nf)
    samples = cells.sum(axis=(1, 3))
    if np.issubdtype(samples.dtype, np.integer):
        samples = np.minimum(samples, (1 << POW_W) - 1)
    excise = invalid[:count * nt].reshape(count, nt).any(axis=1)
    return samples, excise


def detect(frames, nf, nt, integer=False):
    """Instance samples from channelizer Frame objects of one stream.

    The frames must be consecutive from F0. A frame without channel values
    (one that reads old history) must be flagged invalid and counts as zero.
    """
    rows = []
    invalid = []
    for frame in frames:
        flagged = bool(frame.flags["invalid"]) or bool(frame.flags["gap"])
        if frame.chan18_double is None:
            if not flagged:
                raise ValueError(f"frame {frame.number} has no values and no flag")
            rows.append(np.zeros(frame.M, dtype=np.int64 if integer else np.float64))
        elif integer:
            rows.append(stokes_i_int(frame.chan18_double))
        else:
            rows.append(stokes_i_scaled(frame.chan18_double))
        invalid.append(flagged)
    return integrate(np.stack(rows), np.array(invalid), nf, nt)


# Normalizer

def sat8(value):
    """Clamp to signed 8 bits."""
    return saturate(value, SAMPLE_W)[0]


@dataclass
class NormalizerState:
    """Running statistics of every channel of one instance.

    The integer pipeline keeps the mean with 8 fraction bits, the variance,
    a valid bit per channel and the next sample index. The float reference
    uses only mean and var.
    """

    mean: np.ndarray
    var: np.ndarray
    valid: np.ndarray = None
    count: int = 0


def norm_rsqrt(index):
    """Normalizer table R(i) = round(2^16 / sqrt((i + 0.5) / 64)) for i in 64 to 255."""
    return int(np.floor(2.0 ** 16 / np.sqrt((index + 0.5) / 64.0) + 0.5))


NORM_TABLE = {index: norm_rsqrt(index) for index in range(64, 256)}


def norm_scale(deviation, var):
    """sat8 of about 16 d / sqrt(v) with the table, for one channel's Python integers."""
    exponent = (var.bit_length() - 1) // 2
    ratio = NORM_TABLE[(var << 6) >> (2 * exponent)]
    magnitude = (abs(deviation) * ratio + (1 << (11 + exponent))) >> (12 + exponent)
    return max(-128, min(127, magnitude if deviation >= 0 else -magnitude))


def normalize_int(samples, excise, norm_log2, state=None):
    """Integer normalizer, bit-exact to the specification.

    A channel seeds its mean from its first live sample with a variance of
    0, and the output is 0 while t < 2^k, while the channel is not live and
    while the variance is 0. Python integers are used because d^2 of 32-bit
    samples does not fit 64 bits.
    """
    samples = np.asarray(samples)
    count, channels = samples.shape
    if state is None or state.valid is None:
        state = NormalizerState([0] * channels, [0] * channels, [False] * channels, 0)
    mean = [int(value) for value in state.mean]
    var = [int(value) for value in state.var]
    valid = [bool(value) for value in state.valid]
    if fits_int64(samples, mean, var):
        return normalize_int64(samples, excise, norm_log2, state, mean, var, valid)
    shift = norm_log2
    out = np.zeros((count, channels), dtype=np.int64)
    for row in range(count):
        t = state.count + row
        if excise[row]:
            if t == 0:
                valid = [False] * channels
            continue
        values = samples[row].tolist()
        line = out[row]
        for c in range(channels):
            x = int(values[c])
            deviation = x - (mean[c] >> 8)
            if t != 0 and valid[c]:
                if t >= 1 << shift and var[c] > 0:
                    line[c] = norm_scale(deviation, var[c])
                mean[c] += ((x << 8) - mean[c]) >> shift
                var[c] += (deviation * deviation - var[c]) >> shift
            else:
                mean[c] = x << 8
                var[c] = 0
                valid[c] = True
    return out, NormalizerState(mean, var, valid, state.count + count)


# Sample magnitude below which every step of the integer normalizer fits 64 bits
INT64_SAMPLE_LIMIT = 1 << 30
NORM_TABLE_ARRAY = np.array([NORM_TABLE.get(index, 0) for index in range(256)], dtype=np.int64)


def fits_int64(samples, mean, var):
    """True when normalize_int64 gives the same result as Python integers."""
    if samples.dtype.kind not in "iu" or samples.size == 0:
        return False
    if int(np.abs(samples.astype(np.int64)).max()) >= INT64_SAMPLE_LIMIT:
        return False
    return all(abs(value) < INT64_SAMPLE_LIMIT << 8 for value in mean) and \
        all(0 <= value < 1 << 60 for value in var)


def bit_length(value):
    """int.bit_length of every entry of a non-negative int64 array."""
    length = np.zeros_like(value)
    rest = value.copy()
    for step in (32, 16, 8, 4, 2, 1):
        big = rest >= np.int64(1) << np.int64(step)
        length = np.where(big, length + step, length)
        rest = np.where(big, rest >> np.int64(step), rest)
    return length + (rest > 0)


def norm_scale_array(deviation, var):
    """norm_scale of int64 arrays, var above 0."""
    exponent = (bit_length(var) - 1) // 2
    down = 2 * exponent - 6
    index = np.where(down >= 0, var >> np.maximum(down, 0), var << np.maximum(-down, 0))
    ratio = NORM_TABLE_ARRAY[index]
    magnitude = (np.abs(deviation) * ratio + (np.int64(1) << (11 + exponent))) >> (12 + exponent)
    return np.clip(np.where(deviation >= 0, magnitude, -magnitude), -128, 127)


def normalize_int64(samples, excise, norm_log2, state, mean, var, valid):
    """normalize_int on int64 arrays, one row of channels at a time."""
    count, channels = samples.shape
    samples = samples.astype(np.int64)
    mean = np.array(mean, dtype=np.int64)
    var = np.array(var, dtype=np.int64)
    valid = np.array(valid, dtype=bool)
    shift = np.int64(norm_log2)
    out = np.zeros((count, channels), dtype=np.int64)
    for row in range(count):
        t = state.count + row
        if excise[row]:
            if t == 0:
                valid[:] = False
            continue
        x = samples[row]
        deviation = x - (mean >> 8)
        live = valid if t != 0 else np.zeros(channels, dtype=bool)
        if t >= 1 << norm_log2:
            emit = live & (var > 0)
            if emit.any():
                out[row, emit] = norm_scale_array(deviation[emit], var[emit])
        mean = np.where(live, mean + (((x << 8) - mean) >> shift), x << 8)
        var = np.where(live, var + ((deviation * deviation - var) >> shift), 0)
        valid = np.ones(channels, dtype=bool)
    return out, NormalizerState(mean.tolist(), var.tolist(), valid.tolist(), state.count + count)


def normalize_float(samples, excise, norm_log2, scale=NORM_SCALE, state=None):
    """Normalizer formulas of the specification in floating point.

    The statistics follow the integer pipeline step for step (seed from the
    first live sample, no output while t < 2^k, while the channel is not
    live or while the variance is 0), with exact real arithmetic in place
    of the shifts, the table and the rounding to 8 bits.
    """
    samples = np.asarray(samples, dtype=np.float64)
    count, channels = samples.shape
    if state is None or state.valid is None:
        state = NormalizerState(np.zeros(channels), np.zeros(channels), np.zeros(channels, dtype=bool), 0)
    mean = np.array(state.mean, dtype=np.float64)
    var = np.array(state.var, dtype=np.float64)
    valid = np.array(state.valid, dtype=bool)
    factor = 2.0 ** -norm_log2
    out = np.zeros((count, channels), dtype=np.float64)
    for row in range(count):
        t = state.count + row
        if excise[row]:
            if t == 0:
                valid[:] = False
            continue
        x = samples[row]
        deviation = x - mean
        live = valid if t != 0 else np.zeros(channels, dtype=bool)
        root = np.sqrt(var)
        emit = live & (root > 0) & (t >= 1 << norm_log2)
        out[row] = np.divide(scale * deviation, root, out=np.zeros(channels), where=emit)
        mean = np.where(live, mean + deviation * factor, x)
        var = np.where(live, var + (deviation * deviation - var) * factor, 0.0)
        valid[:] = True
    return out, NormalizerState(mean, var, valid, state.count + count)


def zero_dm_int(out, excise):
    """Subtract the mean over the channels of each sample, rounded half away from zero, with sat8."""
    channels = out.shape[1]
    total = out.sum(axis=1, keepdims=True)
    offset = np.sign(total) * ((2 * np.abs(total) + channels) // (2 * channels))
    return np.where(np.asarray(excise)[:, None], 0, sat8(out - offset))


def normalize(samples, excise, norm_log2, integer=True, zero_dm=False, scale=NORM_SCALE, state=None):
    """Normalized instance samples s_c(t).

    The integer pipeline follows normalize_int() and the float reference
    normalize_float(), which evaluates the same formulas in floating point.
    Zero-DM subtraction removes the mean over the channels of each sample,
    rounded in the integer pipeline and exact in the float reference.

    Returns:
        (out, state): out is (T, C), int64 when integer, otherwise float
        without rounding or saturation. Excised samples are 0.
    """
    excise = np.asarray(excise, dtype=bool)
    if integer:
        out, state = normalize_int(samples, excise, norm_log2, state=state)
        if zero_dm:
            out = zero_dm_int(out, excise)
        return out, state
    out, state = normalize_float(samples, excise, norm_log2, scale=scale, state=state)
    if zero_dm:
        out = np.where(excise[:, None], 0.0, out - out.mean(axis=1, keepdims=True))
    return out, state


# Filterbank ring and records

def ring_address(t, c, channels, base=0):
    """Byte address of sample s_c(t) in the instance window."""
    t = np.asarray(t, dtype=np.int64)
    c = np.asarray(c, dtype=np.int64)
    tile = (t // TILE) % RING_TILES
    return base + 16 * channels * tile + BEAT_BYTES * (c // 4) + 16 * (c % 4) + t % TILE


def record_address(d, channels, base=0):
    """Byte address of the boxcar record of trial d."""
    return base + RING_SAMPLES * channels + RECORD_BYTES * d


def window_bytes(channels, ndm):
    """Smallest window that holds the ring and the records."""
    return channels * RING_SAMPLES + ndm * RECORD_BYTES


def ring_image(out, first_sample=0, base=0, image=None):
    """Ring bytes after writing samples first_sample, first_sample + 1, ...

    Arguments:
        out: (T, C) signed 8-bit samples.
        image: bytearray of the ring to update, or None for a zero ring.

    Returns:
        A bytearray of 16 C x 1,024 bytes addressed from the window base.
        Only whole row tiles are written, as the normalizer does.
    """
    out = np.asarray(out, dtype=np.int64)
    count, channels = out.shape
    if first_sample % TILE or channels % 16:
        raise ValueError("the stream must start on a row tile and C must be a multiple of 16")
    size = 16 * channels * RING_TILES
    if image is None:
        image = bytearray(size)
    whole = count - count % TILE
    t = np.arange(first_sample, first_sample + whole)
    address = ring_address(t[:, None], np.arange(channels)[None, :], channels)
    flat = np.frombuffer(image, dtype=np.uint8).copy()
    flat[address.ravel()] = (out[:whole] & 0xFF).ravel().astype(np.uint8)
    image[:] = flat.tobytes()
    return image


def ring_samples(image, channels, t):
    """Signed samples of every channel at instance samples t, read back from a ring image."""
    flat = np.frombuffer(bytes(image), dtype=np.int8)
    t = np.asarray(t, dtype=np.int64)
    address = ring_address(t[:, None], np.arange(channels)[None, :], channels)
    return flat[address].astype(np.int64)


def check_tile_bursts(bursts, tile, channels, base=0):
    """Check the write bursts of one row tile.

    Arguments:
        bursts: list of (address, beats) in issue order.

    Returns:
        A list of problems, empty when the bursts cover the tile exactly
        once, are beat aligned, hold at most 64 beats and never cross 4 KB.
    """
    problems = []
    start = base + 16 * channels * (tile % RING_TILES)
    expected = set(range(start, start + 16 * channels, BEAT_BYTES))
    seen = []
    for address, beats in bursts:
        if address % BEAT_BYTES:
            problems.append(f"burst at {address:#x} not beat aligned")
        if not 1 <= beats <= MAX_BURST_BEATS:
            problems.append(f"burst at {address:#x} has {beats} beats")
        last = address + beats * BEAT_BYTES - 1
        if address // PAGE_BYTES != last // PAGE_BYTES:
            problems.append(f"burst at {address:#x} crosses 4 KB")
        seen.extend(range(address, address + beats * BEAT_BYTES, BEAT_BYTES))
    if len(seen) != len(set(seen)):
        problems.append("a beat is written twice")
    if set(seen) != expected:
        problems.append("bursts do not cover the tile exactly")
    return problems


# Dedispersion

def bottom_delay(cfg, d):
    """B(d) = DM0 + d DMSTEP, samples x 2^8."""
    return cfg.dm0 + d * cfg.dm_step


def delay_max(cfg):
    """D_max = ceil(B(N_DM - 1) / 2^8)."""
    return ceil_div(bottom_delay(cfg, cfg.ndm - 1), 1 << DELAY_FRAC_BITS)


def table_entries(table, nf):
    """Delay table entries U(c N_f + floor(N_f / 2)) of the instance channels."""
    table = np.asarray(table, dtype=np.int64)
    return table[nf // 2::nf]


def delays(cfg, table):
    """(N_DM, C) integer delays Delta(d, c) from the 16-bit delay table of M entries."""
    units = table_entries(table, cfg.nf)
    bottom = bottom_delay(cfg, np.arange(cfg.ndm, dtype=np.int64))
    product = bottom[:, None] * units[None, :]
    return (product + (1 << 23)) >> 24


def unit_table(M, f_top=1.0, f_bottom=0.5):
    """Delay table u(c) x 2^16 for a band falling from f_top at channel 0 to f_bottom.

    u follows the cold-plasma law, 0 at the top of the band and 1 at the
    bottom, clamped to 16 bits.
    """
    freq = f_top + (f_bottom - f_top) * (np.arange(M) + 0.5) / M
    u = (freq ** -2 - f_top ** -2) / (f_bottom ** -2 - f_top ** -2)
    return np.clip(round_half_up(u * (1 << UFRAC_W)), 0, (1 << UFRAC_W) - 1)


def job_sizes(ndm):
    """Trials of each job of a block, first jobs one larger."""
    jobs = ceil_div(ndm, LANES)
    small, extra = divmod(ndm, jobs)
    return [small + 1] * extra + [small] * (jobs - extra)


def jobs(ndm):
    """(first trial, trials) of each job of a block, in order."""
    result = []
    first = 0
    for size in job_sizes(ndm):
        result.append((first, size))
        first += size
    return result


def block_ready_sample(cfg, block):
    """Last sample the ring must hold before block b is ready, without SK."""
    return BLOCK * block + BLOCK - 1 + delay_max(cfg)


def dedisperse(out, delay, block, sk_zero=None, first_sample=0):
    """Dedispersed series x_d(t) of one block, exact.

    Arguments:
        out: (T, C) normalized samples from instance sample first_sample on,
            integer or float.
        delay: (N_DM, C) delays.
        block: block index b, samples 256 b to 256 b + 255.
        sk_zero: optional (T, C) booleans, samples read as 0.

    Returns:
        (N_DM, 256) sums, int64 for integer input.
    """
    out = np.asarray(out)
    if sk_zero is not None:
        out = np.where(sk_zero, 0, out)
    delay = np.asarray(delay, dtype=np.int64)
    ndm, channels = delay.shape
    start = BLOCK * block - first_sample
    need = start + BLOCK + int(delay.max())
    if start < 0 or need > out.shape[0]:
        raise ValueError(f"block {block} needs samples up to {need + first_sample}")
    t = start + np.arange(BLOCK)
    result = np.zeros((ndm, BLOCK), dtype=out.dtype)
    column = np.arange(channels)
    for d in range(ndm):
        result[d] = out[t[:, None] + delay[d][None, :], column[None, :]].sum(axis=1)
    if np.issubdtype(result.dtype, np.integer):
        limit = 1 << (ACC_W - 1)
        if result.min() < -limit or result.max() >= limit:
            raise ValueError("dedispersed sum outside 20 bits")
    return result


def drain_order(ndm):
    """(job, d, row, part) of every drained beat of a block, in order."""
    order = []
    for index, (first, size) in enumerate(jobs(ndm)):
        for d in range(first, first + size):
            for row in range(ROWS):
                for part in range(ROW // PART):
                    order.append((index, d, row, part))
    return order


def window_tiles(cfg, table, block, first, size):
    """Row tiles that each channel's window spans for one job.

    The window of channel c is [t0 + Delta(d_lo, c), t0 + Delta(d_hi, c) + 256)
    with t0 = 256 b, rounded out to row tiles.
    """
    delay = delays(cfg, table)
    start = BLOCK * block + delay[first]
    end = BLOCK * block + delay[first + size - 1] + BLOCK - 1
    return end // TILE - start // TILE + 1


# Admission

def tiles_per_window(cfg):
    """T = ceil((D_max + 256) / 16) + 1."""
    return ceil_div(delay_max(cfg) + BLOCK, TILE) + 1


def job_clocks(cfg, size):
    """Clocks charged per 32-channel block for a job of size trials."""
    return max(COMPUTE_CLOCKS * size, FETCH_CLOCKS * tiles_per_window(cfg))


def block_work(cfg):
    """W, the clocks per 32 channels that the engine spends on one block."""
    return sum(job_clocks(cfg, size) for size in job_sizes(cfg.ndm))


def job_overlap(cfg, size):
    """E, the clocks of a job's first window load that the job before may not cover.

    E = max(0, min(128 g, 9 T) - 64), charged as E x M/256 engine clocks.
    """
    shorter = min(COMPUTE_CLOCKS * size, FETCH_CLOCKS * tiles_per_window(cfg))
    return max(0, shorter - SHORTEST_BLOCK)


def job_charge(cfg, size, M):
    """Engine clocks that the scheduler charges for one job of size trials."""
    return cfg.channels(M) * job_clocks(cfg, size) / CHANNEL_BLOCK + job_overlap(cfg, size) * M / 256


def load(cfg):
    """Admission load, 2^24 for the whole engine."""
    overlap = sum(job_overlap(cfg, size) for size in job_sizes(cfg.ndm))
    return ceil_div((1 << LOAD_SHIFT) * (8 * block_work(cfg) + cfg.nf * overlap), cfg.nf * cfg.nt)


def compute_load(cfg):
    """Load when compute dominates, ceil(2^20 N_DM / (N_f N_t))."""
    return ceil_div((1 << 20) * cfg.ndm, cfg.nf * cfg.nt)


def commit_reason(cfg, M, other_loads=(), window_size=None):
    """First failing commit check of the range, delay, step, N_f, size and load rules.

    Arguments:
        other_loads: loads of the other running instances.
        window_size: window size in bytes, or None to skip that check.
    """
    if not (1 <= cfg.ndm <= MAX_NDM and 1 <= cfg.nt <= MAX_NT and 1 <= cfg.nf <= MAX_NF):
        return COMMIT_RANGE
    if cfg.nsk not in SK_WINDOWS:
        return COMMIT_RANGE
    if bottom_delay(cfg, cfg.ndm - 1) >= MAX_DELAY << DELAY_FRAC_BITS:
        return COMMIT_DELAY
    if cfg.dm_step > MAX_STEP:
        return COMMIT_STEP
    if M % cfg.nf:
        return COMMIT_NF
    if window_size is not None and window_size < window_bytes(M // cfg.nf, cfg.ndm):
        return COMMIT_WINDOW_SIZE
    if load(cfg) + sum(other_loads) > LOAD_LIMIT:
        return COMMIT_LOAD
    return COMMIT_OK


# Boxcar and threshold

@dataclass
class Peak:
    """One boxcar event, following cor_peak_t."""

    kind: str
    block: int
    dm: int
    sample: int = 0
    width_log2: int = 0
    snr: float = 0.0


@dataclass
class BoxcarState:
    """Boxcar history and statistics of every trial of one instance."""

    history: np.ndarray
    mean: np.ndarray
    var: np.ndarray
    blocks: int = 0


def boxcar_state(ndm, integer=True):
    """Boxcar state after a restart or a DM-grid change.

    In the integer pipeline the mean m carries 8 fraction bits and the
    variance V 16, so m = 2^8 mean and V = 2^16 variance.
    """
    dtype = np.int64 if integer else np.float64
    return BoxcarState(np.zeros((ndm, HISTORY), dtype=dtype), np.zeros(ndm, dtype=dtype),
                       np.zeros(ndm, dtype=dtype))


def snr_code(snr):
    """S/N as the u8.8 register value, truncated and saturated."""
    code = np.floor(np.maximum(np.asarray(snr, dtype=np.float64), 0.0) * (1 << SNR_FRAC_BITS))
    return np.minimum(code, (1 << SNR_W) - 1).astype(np.int64)


def boxcar_block(series, block, cfg, state, integer=True):
    """Boxcar search of one block of every trial.

    Arguments:
        series: (N_DM, 256) dedispersed series x_d of the block.
        state: BoxcarState, updated in place.

    Returns:
        (events, snr, sample): events in drain order (a PEAK per row at
        most, a DM_END after every trial, a BLOCK_END at the end), the
        (N_DM, ROWS, widths) S/N of every row and width, and the sample of
        each of those maxima. S/N is the u8.8 code when integer, otherwise
        the float value.

    A block is scaled with the statistics of the blocks before it. In the
    integer pipeline every block n < max(W, 1) after a restart or a DM-grid
    change, W being the warm-up count, sets them to its own (m = S1,
    V = 256 S2 - S1^2), and every later block moves them by
    m += (S1 - m) >> k and V += (256 S2 - S1^2 - V) >> k with floor
    shifts and k = box_stat_log2. The first searched block is therefore
    scaled by the last warm-up block alone. The S/N scaling is exact. The
    float reference uses the same rule with exact arithmetic, so that both
    pipelines measure a pulse against the same noise estimate.
    """
    series = np.asarray(series)
    ndm = series.shape[0]
    shift = cfg.box_shift
    if integer:
        series = series.astype(np.int64)
        centred = (series << 8) - state.mean[:, None] + (1 << (shift + 7))
        scaled = saturate(centred >> (shift + 8), BOX_W)[0]
        sigma = np.sqrt(state.var.astype(np.float64)) * 2.0 ** -8
    else:
        scaled = (series - state.mean[:, None]) * 2.0 ** -shift
        sigma = np.sqrt(state.var)
    joined = np.concatenate([state.history, scaled], axis=1)
    running = np.concatenate([np.zeros((ndm, 1), dtype=joined.dtype), np.cumsum(joined, axis=1)], axis=1)
    top = HISTORY + 1 + np.arange(BLOCK)
    snr = np.zeros((ndm, ROWS, len(WIDTHS)))
    place = np.zeros((ndm, ROWS, len(WIDTHS)), dtype=np.int64)
    for index, width in enumerate(WIDTHS):
        sums = (running[:, top] - running[:, top - width]).reshape(ndm, ROWS, ROW)
        place[:, :, index] = np.argmax(sums, axis=2)
        best = np.max(sums, axis=2).astype(np.float64)
        norm = sigma[:, None] * np.sqrt(width)
        snr[:, :, index] = np.divide(best * 2.0 ** shift, norm, out=np.zeros_like(best), where=norm[:, :] > 0)
    if integer:
        snr = snr_code(snr).astype(np.float64)
    events = []
    live = state.blocks >= cfg.warmup
    level = cfg.snr_thresh * (1.0 if integer else 2.0 ** -SNR_FRAC_BITS)
    for d in range(ndm):
        for row in range(ROWS):
            index = int(np.argmax(snr[d, row]))
            value = snr[d, row, index]
            if live and sigma[d] > 0 and value > 0 and value >= level:
                sample = BLOCK * block + ROW * row + int(place[d, row, index])
                events.append(Peak(PEAK, block, d, sample, index, int(value) if integer else float(value)))
        events.append(Peak(DM_END, block, d))
    events.append(Peak(BLOCK_END, block, ndm - 1))

    # Update the trial statistics
    state.history = joined[:, -HISTORY:].copy()
    if integer:
        sum1 = series.sum(axis=1)
        sum2 = (series * series).sum(axis=1)
        block_mean = sum1
        block_var = BLOCK * sum2 - sum1 * sum1
    else:
        block_mean = series.mean(axis=1).astype(np.float64)
        block_var = series.astype(np.float64).var(axis=1)
    if state.blocks < max(cfg.warmup, 1):
        state.mean = block_mean
        state.var = block_var
    elif integer:
        state.mean = state.mean + ((block_mean - state.mean) >> cfg.box_stat_log2)
        state.var = state.var + ((block_var - state.var) >> cfg.box_stat_log2)
    else:
        factor = 2.0 ** -cfg.box_stat_log2
        state.mean = state.mean + (block_mean - state.mean) * factor
        state.var = state.var + (block_var - state.var) * factor
    state.blocks += 1
    sample = BLOCK * block + ROW * np.arange(ROWS)[None, :, None] + place
    return events, snr, sample


# Sifter and candidate queue

@dataclass
class Candidate:
    """A closed cluster, following cor_cand_t, with the peaks that formed it."""

    sample: int
    dm: int
    width_log2: int
    snr: float
    peaks: int
    dm_extent: int
    block: int = 0
    members: tuple = ()


@dataclass
class Cluster:
    """An open cluster of peaks."""

    first: int
    last: int
    last_dm: int
    low_dm: int
    high_dm: int
    best: Peak
    peaks: int = 1
    opened: int = 0
    members: list = field(default_factory=list)

    def candidate(self):
        return Candidate(
            self.best.sample,
            self.best.dm,
            self.best.width_log2,
            self.best.snr,
            min(self.peaks, 0xFFFF),
            self.high_dm - self.low_dm,
            self.best.block,
            tuple(self.members),
        )


@dataclass
class SifterResult:
    """Candidates of a run, with counters."""

    candidates: list = field(default_factory=list)
    queued: list = field(default_factory=list)
    triggers: list = field(default_factory=list)
    quota_drops: int = 0
    queue_drops: int = 0


class Sifter:
    """Clustering, block quota, queue and trigger selection of one instance.

    Clusters sit in 16 slots. A new cluster takes the lowest free slot, a
    peak that matches several clusters joins the lowest matching slot, and
    when every slot is open the weakest cluster (lowest slot on a tie) is
    closed first. Clusters closed by one event become candidates in slot
    order, which the specification leaves free.
    """

    def __init__(self, cfg, queue=None, integer=True):
        self.cfg = cfg
        self.dump_level = cfg.dump_thresh * (1.0 if integer else 2.0 ** -SNR_FRAC_BITS)
        self.slots = [None] * MAX_CLUSTERS
        self.opened = 0
        self.block_count = 0
        self.queue = queue if queue is not None else CandidateQueue()
        self.result = SifterResult()

    @property
    def open(self):
        """Open clusters in slot order."""
        return [cluster for cluster in self.slots if cluster is not None]

    def _matches(self, cluster, peak):
        width = 1 << peak.width_log2
        start = peak.sample - width + 1 - self.cfg.time_tol
        end = peak.sample + self.cfg.time_tol
        return (
            abs(peak.dm - cluster.last_dm) <= self.cfg.dm_tol
            and start <= cluster.last and end >= cluster.first
            and abs(peak.width_log2 - cluster.best.width_log2) <= self.cfg.width_tol
        )

    def _close(self, slot):
        candidate = self.slots[slot].candidate()
        self.slots[slot] = None
        self.result.candidates.append(candidate)
        if self.block_count >= self.cfg.block_quota:
            self.result.quota_drops += 1
            return
        self.block_count += 1
        if not self.queue.push(candidate):
            self.result.queue_drops += 1
        else:
            self.result.queued.append(candidate)
        if candidate.snr >= self.dump_level:
            self.result.triggers.append(candidate)

    def _join(self, cluster, peak):
        width = 1 << peak.width_log2
        cluster.first = min(cluster.first, peak.sample - width + 1)
        cluster.last = max(cluster.last, peak.sample)
        cluster.last_dm = peak.dm
        cluster.low_dm = min(cluster.low_dm, peak.dm)
        cluster.high_dm = max(cluster.high_dm, peak.dm)
        cluster.peaks += 1
        cluster.members.append(peak)
        if peak.snr > cluster.best.snr:
            cluster.best = peak

    def event(self, peak):
        """Process one boxcar event."""
        if peak.kind == PEAK:
            for cluster in self.slots:
                if cluster is not None and self._matches(cluster, peak):
                    self._join(cluster, peak)
                    return

            # Free the weakest slot when every slot is open
            if None not in self.slots:
                weakest = min(range(MAX_CLUSTERS), key=lambda slot: (self.slots[slot].best.snr, slot))
                self._close(weakest)
            width = 1 << peak.width_log2
            slot = self.slots.index(None)
            self.slots[slot] = Cluster(peak.sample - width + 1, peak.sample, peak.dm, peak.dm, peak.dm, peak,
                                       opened=self.opened, members=[peak])
            self.opened += 1
        elif peak.kind == DM_END:
            for slot, cluster in enumerate(self.slots):
                if cluster is not None and cluster.last_dm + self.cfg.dm_tol <= peak.dm:
                    self._close(slot)
        elif peak.kind == BLOCK_END:
            for slot, cluster in enumerate(self.slots):
                if cluster is not None:
                    self._close(slot)
            self.block_count = 0
        else:
            raise ValueError(f"unknown event {peak.kind}")

    def run(self, events):
        for peak in events:
            self.event(peak)
        return self.result


class CandidateQueue:
    """Candidate queue of 256 entries."""

    def __init__(self, depth=QUEUE_DEPTH):
        self.depth = depth
        self.entries = []
        self.drops = 0

    def push(self, candidate):
        if len(self.entries) >= self.depth:
            self.drops += 1
            return False
        self.entries.append(candidate)
        return True

    def pop(self):
        return self.entries.pop(0) if self.entries else None

    def level(self):
        return len(self.entries)


def trigger_span(candidate, cfg, start_frame, pre, post, M, seg_log2, sweep=None):
    """Frames [S, E) a candidate asks to dump, and the segments n it may need.

    A tree instance gives its trial's sweep, which takes the place of
    ceil(B(d) / 2^8).
    """
    def frame(t):
        return start_frame + t * cfg.nt

    width = 1 << candidate.width_log2
    first = frame(candidate.sample - width + 1) - pre
    if sweep is None:
        delay = ceil_div(bottom_delay(cfg, candidate.dm), 1 << DELAY_FRAC_BITS)
    else:
        delay = sweep
    end = frame(candidate.sample) + (delay + 1) * cfg.nt + post
    segments = ceil_div((end - first) * 4 * M, 1 << seg_log2) + 1
    return first, end, segments


def candidate_words(candidate):
    """CAND_HEAD0 to CAND_HEAD3 of an integer-pipeline candidate."""
    snr = int(candidate.snr)
    return (
        candidate.sample & 0xFFFFFFFF,
        (candidate.sample >> 32) & 0xFFFF,
        (candidate.dm & 0x7FF) | ((candidate.width_log2 & 7) << 11) | ((snr & 0xFFFF) << 16),
        (candidate.peaks & 0xFFFF) | ((candidate.dm_extent & 0xFFFF) << 16),
    )
