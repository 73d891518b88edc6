"""Synthesis filter bank."""

import numpy as np

TAPS = 12


def analyze(x, M, prototype, first_index=0, count=None):
    """Double-precision analysis bank, the channelizer without quantization.

    X_m[k] = sum_n h[n] x[mD + n] exp(-2 pi j (mD + n) k / M), which is the
    filter, the circular shift by mD mod M and the forward FFT.

    Returns a complex array (frames, M) for mode indices first_index on.
    """
    x = np.asarray(x, dtype=np.complex128)
    h = np.asarray(prototype, dtype=np.float64)
    D = 3 * M // 4
    length = TAPS * M
    available = (x.shape[0] - length) // D + 1 - first_index
    count = available if count is None else min(count, available)
    frames = np.zeros((max(count, 0), M), dtype=np.complex128)
    for index in range(count):
        m = first_index + index
        window = x[m * D:m * D + length] * h
        branch = window.reshape(TAPS, M).sum(axis=0)
        frames[index] = np.fft.fft(np.roll(branch, (m * D) % M))
    return frames


def reconstruct(frames, M, prototype, first_index=0, gains=None, iterations=0):
    """Rebuild one polarization's time series from channel frames.

    The synthesis bank is the adjoint of the analysis bank with the same
    prototype: every frame's inverse DFT is placed at its own absolute
    phase (undoing the circular shift), tiled over 12M samples, weighted by
    the prototype and overlap-added at mD. The result is divided by the
    bank's periodic gain M sum_m h[t - mD]^2.

    Arguments:
        frames: complex array (F, M), channel values of consecutive frames of
            one mode and one polarization, frame f having mode index
            first_index + f. Channel k is DFT bin k.
        M: channel count.
        prototype: the 12M analysis taps (float or integer).
        first_index: mode index of the first frame.
        gains: optional per-channel gains to divide out.
        iterations: refinement passes. Each pass analyzes the current
            estimate, rebuilds the residual and adds it, which cancels the
            prototype's own aliasing (about 60 dB SNR after none, over 100 dB
            after one with the default design) but trims 12M samples from the
            start and 45M/4 from the end of the result.

    Returns:
        (xhat, start, stop): xhat is the reconstruction of mode samples
        start to stop - 1, those that every overlapping frame covers. Its
        scale follows the prototype's and the channel scaling, snr_db fits it.
    """
    frames = np.asarray(frames, dtype=np.complex128)
    if gains is not None:
        frames = frames / np.asarray(gains, dtype=np.float64)
    xhat, start, stop = _adjoint(frames, M, prototype, first_index)
    D = 3 * M // 4
    length = TAPS * M
    for _ in range(iterations):
        # Rebuild the estimate's own frames and the residual
        padded = np.zeros(stop, dtype=np.complex128)
        padded[start:] = xhat
        covered = (stop - length) // D + 1 - first_index
        echo = analyze(padded, M, prototype, first_index, covered)
        residual, _, stop_residual = _adjoint(frames[:covered] - echo, M, prototype, first_index)
        stop_residual = min(stop_residual, stop)
        xhat = xhat[:stop_residual - start] + residual[:stop_residual - start]
        trim_start = start + length
        trim_stop = stop_residual
        if trim_stop <= trim_start:
            raise ValueError("too few frames for the refinement passes")
        xhat = xhat[trim_start - start:trim_stop - start]
        start, stop = trim_start, trim_stop
    return xhat, start, stop


def _adjoint(frames, M, prototype, first_index):
    if frames.ndim != 2 or frames.shape[1] != M:
        raise ValueError("frames must be an array (F, M)")
    h = np.asarray(prototype, dtype=np.float64)
    if h.shape != (TAPS * M,):
        raise ValueError(f"prototype must have {TAPS * M} taps")
    D = 3 * M // 4
    length = TAPS * M
    count = frames.shape[0]
    origin = first_index * D
    out = np.zeros((count - 1) * D + length, dtype=np.complex128)

    # Overlap-add each frame at its absolute phase
    for index in range(count):
        m = first_index + index
        periodic = M * np.fft.ifft(frames[index])
        aligned = np.tile(np.roll(periodic, -((m * D) % M)), TAPS)
        out[index * D:index * D + length] += h * aligned

    # Divide out the periodic bank gain
    gain = M * (h.reshape(length // D, D) ** 2).sum(axis=0)
    start = origin + length - D
    stop = origin + count * D
    if stop <= start:
        raise ValueError("too few frames to cover any sample")
    times = np.arange(start, stop)
    xhat = out[start - origin:stop - origin] / gain[times % D]
    return xhat, start, stop


def snr_db(x, xhat, band=None, fit=True):
    """In-band SNR of a reconstruction, in dB.

    Arguments:
        x: the original samples, aligned with xhat.
        xhat: the reconstruction.
        band: (low, high) frequency range in cycles per sample, or a list of
            such ranges, where signal and error powers are measured (from
            the FFT of the whole record), or None for the full band.
        fit: fit one complex scale factor of xhat to x by least squares.
    """
    x = np.asarray(x, dtype=np.complex128)
    xhat = np.asarray(xhat, dtype=np.complex128)
    if x.shape != xhat.shape:
        raise ValueError("x and xhat differ in length")
    if fit:
        scale = np.vdot(xhat, x) / np.vdot(xhat, xhat)
        xhat = xhat * scale
    error = x - xhat
    if band is None:
        signal_power = np.sum(np.abs(x) ** 2)
        error_power = np.sum(np.abs(error) ** 2)
    else:
        ranges = [band] if np.isscalar(band[0]) else band
        freqs = np.fft.fftfreq(x.shape[0])
        mask = np.zeros(x.shape[0], dtype=bool)
        for low, high in ranges:
            mask |= (freqs >= low) & (freqs < high)
        signal_power = np.sum(np.abs(np.fft.fft(x)[mask]) ** 2)
        error_power = np.sum(np.abs(np.fft.fft(error)[mask]) ** 2)
    if error_power == 0:
        return np.inf
    return float(10.0 * np.log10(signal_power / error_power))
