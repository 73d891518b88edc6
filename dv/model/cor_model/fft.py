"""FFT scaling and stage helpers."""

import numpy as np

NUM_R2_STAGES = 12
FFT_W = 18
R3_SHIFT_BITS = 2
SAT_LIMIT = float(1 << (FFT_W - 1))


def radix3(M):
    """True when M = 3 x 2^n, so the radix-3 stage is active."""
    return M % 3 == 0


def pow2_log2(M):
    """n such that M = 2^n or 3 x 2^n."""
    base = M // 3 if radix3(M) else M
    return int(base).bit_length() - 1


def active_r2_stages(M):
    """Radix-2 stage numbers s active for M (span 2^(11-s))."""
    return list(range(NUM_R2_STAGES - pow2_log2(M), NUM_R2_STAGES))


def stage_shifts(M, fft_scale):
    """Shift of every active stage, in pipeline order.

    Arguments:
        M: channel count.
        fft_scale: the CHAN_SCALE register value, [1:0] radix-3 shift and
            bit 2 + s for radix-2 stage s.

    Returns:
        A list of (name, shift) pairs, 'r3' first when active, then 'r2_<s>'.
    """
    shifts = []
    if radix3(M):
        shifts.append(("r3", fft_scale & 0x3))
    for stage in active_r2_stages(M):
        shifts.append((f"r2_{stage}", (fft_scale >> (R3_SHIFT_BITS + stage)) & 1))
    return shifts


def total_shift(M, fft_scale):
    """S, the sum of the shifts of the active stages."""
    return sum(shift for _, shift in stage_shifts(M, fft_scale))


def fft_double(v, M, fft_scale):
    """Forward transform X[k] = 2^-S sum_n v[n] exp(-2 pi j n k / M).

    ``v`` may hold several rows, the transform runs along the last axis.
    """
    return np.fft.fft(np.asarray(v, dtype=np.complex128), n=M, axis=-1) * 2.0 ** (
        -total_shift(M, fft_scale)
    )


def stage_peaks(v, M, fft_scale):
    """Largest magnitude after each active stage of a decimation-in-frequency FFT.

    The stages are computed in double precision with each stage's shift
    applied and no saturation. Magnitudes do not depend on where a design
    places its twiddle rotations, so the result bounds every I and Q value
    of any DIF pipeline with the same stage order.

    Returns:
        A list of (name, peak) pairs in pipeline order.
    """
    names = [name for name, _ in stage_shifts(M, fft_scale)]
    peaks = row_stage_peaks(np.asarray(v).reshape(1, M), M, fft_scale)[0]
    return [(name, float(peak)) for name, peak in zip(names, peaks)]


def row_stage_peaks(v, M, fft_scale):
    """stage_peaks of every row of ``v`` (R, M) at once, as an (R, stages) array."""
    data = np.asarray(v, dtype=np.complex128).reshape(-1, 1, M)
    rows = data.shape[0]
    peaks = []
    for name, shift in stage_shifts(M, fft_scale):
        _, blocks, length = data.shape
        if name == "r3":
            third = length // 3
            parts = data.reshape(rows, blocks, 3, third)
            index = np.arange(third)
            outputs = []
            for row in range(3):
                turn = np.exp(-2j * np.pi * row * np.arange(3) / 3)
                total = np.tensordot(parts, turn, axes=([2], [0]))
                outputs.append(total * np.exp(-2j * np.pi * row * index / length))
            data = np.stack(outputs, axis=2).reshape(rows, blocks * 3, third)
        else:
            half = length // 2
            top = data[:, :, :half]
            bottom = data[:, :, half:]
            twiddle = np.exp(-2j * np.pi * np.arange(half) / length)
            data = np.stack([top + bottom, (top - bottom) * twiddle], axis=2)
            data = data.reshape(rows, blocks * 2, half)
        data = data * 2.0**-shift
        peaks.append(np.max(np.abs(data), axis=(1, 2)))
    return np.stack(peaks, axis=1)


def sat_verdict(v, M, fft_scale, margin=0.02):
    """Predict the fft_sat flag of a frame from its FFT input.

    Returns True when some stage must saturate (a magnitude above
    sqrt(2) x 2^17 forces one part past the limit), False when no stage can
    (every magnitude below 2^17), and None when the outcome depends on
    rounding and rotation details. Stages after an undecided one still
    count: if the undecided stage saturates the flag is set anyway, and if
    it does not, the later values are the ones computed here. ``margin`` is
    the relative guard band.
    """
    return row_sat_verdicts(np.asarray(v).reshape(1, M), M, fft_scale, margin)[0]


def row_sat_verdicts(v, M, fft_scale, margin=0.02):
    """sat_verdict of every row of ``v`` (R, M), as a list."""
    peaks = row_stage_peaks(v, M, fft_scale)
    must = (peaks > np.sqrt(2.0) * SAT_LIMIT * (1.0 + margin)).any(axis=1)
    may = (peaks >= SAT_LIMIT * (1.0 - margin)).any(axis=1)
    return [True if hit else (None if near else False) for hit, near in zip(must, may)]
