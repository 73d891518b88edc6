"""Integer and floating-point models of the boxcar stage."""

import math

import numpy as np

HIST = 128
WIDTHS = 8
STAT_LOG2 = 3
SQRT1_2_Q16 = 46341
Y_MAX = 32767
Y_MIN = -32768
PEAK, DM_END, BLOCK_END = 0, 1, 2


def rsqrt_table():
    table = []
    for index in range(256):
        scaled = (1 << 39) // ((128 + index % 128) * (2 if index >= 128 else 1))
        table.append(min(math.isqrt(scaled), 0xFFFF))
    return table


TABLE = rsqrt_table()


def rsqrt(variance):
    if variance == 0:
        return 0, 0
    msb = variance.bit_length() - 1
    index = ((msb & 1) << 7) | (((variance << (55 - msb)) >> 48) & 0x7F)
    return TABLE[index], 8 + msb // 2


def scale(x, mean, shift):
    value = (x * 256 - mean + (1 << (shift + 7))) >> (shift + 8)
    return max(Y_MIN, min(Y_MAX, value))


def snr_q8(score, rsqrt_value, rsqrt_exp, shift):
    product = score * rsqrt_value
    right = 11 + rsqrt_exp - shift
    value = product >> right if right >= 0 else product << -right
    return min(value, 0xFFFF)


class Record:
    def __init__(self):
        self.hist = [0] * HIST
        self.mean = 0
        self.var = 0
        self.rsqrt = 0
        self.rsqrt_exp = 0
        self.fmean = 0.0
        self.fvar = 0.0


def search_dm(record, x, block, dm, inst, cfg, peak_ok, fresh, seed):
    """Run one DM of one block, returning events and float S/N per peak.

    fresh marks block 0 after a restart or DM-grid change, whose history and
    statistics start from zero. seed marks a block n < max(W, 1), whose
    statistics are set from the block alone."""
    shift, thresh = cfg["shift"], cfg["thresh"]
    if fresh:
        record.__init__()
    y = [scale(int(value), record.mean, shift) for value in x]
    seq = record.hist + y
    yf = list(np.array(record.hist, dtype=float)) + list((np.array(x, dtype=float) - record.fmean) / 2.0**shift)
    events = []
    floats = []
    for row in range(4):
        best = None
        for k in range(WIDTHS):
            w = 1 << k
            top = None
            for i in range(64):
                p = HIST + 64 * row + i
                total = sum(seq[p - w + 1:p + 1])
                if top is None or total > top[0]:
                    top = (total, i)
            total, i = top
            factor = 65536 if k % 2 == 0 else SQRT1_2_Q16
            score = max(total, 0) * factor << (3 - k // 2)
            if best is None or score > best[0]:
                best = (score, k, i)
        score, k, i = best
        if not peak_ok or score == 0:
            continue
        snr = snr_q8(score, record.rsqrt, record.rsqrt_exp, shift)
        if snr == 0 or snr < thresh:
            continue
        sample = block * 256 + 64 * row + i
        events.append((PEAK, inst, block, dm, sample, k, snr))
        p = HIST + 64 * row + i
        w = 1 << k
        ftotal = sum(yf[p - w + 1:p + 1])
        fsnr = ftotal * 2.0**shift / (math.sqrt(record.fvar) * math.sqrt(w)) if record.fvar > 0 else math.inf
        floats.append(fsnr)
    events.append((DM_END, inst, block, dm, 0, 0, 0))

    # Statistics update
    s1 = int(sum(int(v) for v in x))
    s2 = int(sum(int(v) * int(v) for v in x))
    block_var = s2 * 256 - s1 * s1
    fmean = s1 / 256.0
    fvar = block_var / 65536.0
    if seed:
        record.mean, record.var = s1, block_var
        record.fmean, record.fvar = fmean, fvar
    else:
        record.mean += (s1 - record.mean) >> STAT_LOG2
        record.var += (block_var - record.var) >> STAT_LOG2
        record.fmean += (fmean - record.fmean) / 2.0**STAT_LOG2
        record.fvar += (fvar - record.fvar) / 2.0**STAT_LOG2
    record.rsqrt, record.rsqrt_exp = rsqrt(record.var)
    record.hist = y[-HIST:]
    return events, floats


def record_beats(record):
    """The five 512-bit beats of a record as integers."""
    beats = []
    for beat in range(4):
        value = 0
        for lane in range(32):
            value |= (record.hist[32 * beat + lane] & 0xFFFF) << (16 * lane)
        beats.append(value)
    stats = (record.mean & 0xFFFFFFFF) | (record.var << 32) | (record.rsqrt << 88) | (record.rsqrt_exp << 104)
    beats.append(stats)
    return beats
