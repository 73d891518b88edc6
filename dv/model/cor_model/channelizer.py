"""Channelizer model."""

from dataclasses import dataclass, field

import numpy as np

from . import fft as cfft
from .fixed import round_half_up, round_shift, saturate

SIZES = (256, 512, 768, 1024, 1536, 2048, 3072, 4096)
TAPS = 12
WINDOW_HOPS = 16
INVALID_FRAMES = 12
MIN_FIRST_HOP = 3
BEAT_SAMPLES = 3
LANES = 4
PFB_W = 18
COEF_W = 18
GAIN_W = 16
OUT_W = 8
GAIN_FRAC_BITS = 8
COUNT_MASK = (1 << 64) - 1

# Guard band on a requantizer clamp decision, in output LSBs, for values
# computed from the double-precision FFT
REQ_SAT_GUARD = 0.25


def hop(M):
    """Hop D = 3M/4 in samples."""
    return 3 * M // 4


def hop_beats(M):
    """Beats per hop row, M/4."""
    return M // 4


def size_code(M):
    """CHAN_MODE size code of M."""
    return SIZES.index(M)


def requantize(chan18, gains, req_shift):
    """Bit-exact requantizer on 18-bit channel values.

    Arguments:
        chan18: integer-valued complex array (..., M), channel k last.
        gains: M unsigned 16-bit gains g(c).
        req_shift: REQ_SHIFT.

    Returns:
        (chan8, sat, count): chan8 is the integer-valued complex result
        sat8(round(X g / 2^(8 + REQ_SHIFT))), sat is True when any complex
        sample clamped, count the number of clamped complex samples.
    """
    chan18 = np.asarray(chan18)
    gains = np.asarray(gains, dtype=np.int64)
    shift = GAIN_FRAC_BITS + req_shift
    real = np.rint(chan18.real).astype(np.int64) * gains
    imag = np.rint(chan18.imag).astype(np.int64) * gains
    real, real_sat = saturate(round_shift(real, shift), OUT_W)
    imag, imag_sat = saturate(round_shift(imag, shift), OUT_W)
    clamped = real_sat | imag_sat
    chan8 = real + 1j * imag
    return chan8, bool(clamped.any()), int(clamped.sum())


def requantize_double(chan, gains, req_shift):
    """Requantizer applied to double-precision channel values.

    The value is rounded half up to an 18-bit integer and saturated first,
    as the FFT output would be, then requantized bit-exactly.

    Returns:
        (chan8, sat, count) as requantize, except that sat is None when a
        clamp decision lies within REQ_SAT_GUARD output LSBs of its limit.
    """
    chan = np.asarray(chan, dtype=np.complex128)
    gains = np.asarray(gains, dtype=np.float64)
    real, _ = saturate(round_half_up(chan.real), PFB_W)
    imag, _ = saturate(round_half_up(chan.imag), PFB_W)
    chan8, sat, count = requantize(real + 1j * imag, gains.astype(np.int64), req_shift)

    # Flag clamp decisions that FFT rounding could flip
    scale = gains * 2.0 ** -(GAIN_FRAC_BITS + req_shift)
    scaled = np.concatenate([(chan.real * scale).ravel(), (chan.imag * scale).ravel()])
    high = 2 ** (OUT_W - 1) - 0.5
    low = -(2 ** (OUT_W - 1)) - 0.5
    near = (np.abs(scaled - high) < REQ_SAT_GUARD) | (np.abs(scaled - low) < REQ_SAT_GUARD)
    if near.any():
        sat = None
    return chan8, sat, count


def requantize_frames(chan, gains, req_shift):
    """requantize_double of each frame of ``chan`` (F, 2, M), as lists of sat and count."""
    chan = np.asarray(chan, dtype=np.complex128)
    gains = np.asarray(gains, dtype=np.float64)
    real, _ = saturate(round_half_up(chan.real), PFB_W)
    imag, _ = saturate(round_half_up(chan.imag), PFB_W)
    shift = GAIN_FRAC_BITS + req_shift
    int_gains = gains.astype(np.int64)
    real8, real_sat = saturate(round_shift(real * int_gains, shift), OUT_W)
    imag8, imag_sat = saturate(round_shift(imag * int_gains, shift), OUT_W)
    clamped = (real_sat | imag_sat).reshape(chan.shape[0], -1)
    chan8 = real8 + 1j * imag8

    # Flag clamp decisions that FFT rounding could flip
    scale = gains * 2.0 ** -(GAIN_FRAC_BITS + req_shift)
    high = 2 ** (OUT_W - 1) - 0.5
    low = -(2 ** (OUT_W - 1)) - 0.5
    near = np.zeros(chan.shape[0], dtype=bool)
    for part in (chan.real * scale, chan.imag * scale):
        part = part.reshape(chan.shape[0], -1)
        near |= ((np.abs(part - high) < REQ_SAT_GUARD) | (np.abs(part - low) < REQ_SAT_GUARD)).any(axis=1)
    sats = [None if close else bool(any_clamp) for close, any_clamp in zip(near, clamped.any(axis=1))]
    return chan8, sats, clamped.sum(axis=1).tolist()


def level_gain(chan18, target_rms, req_shift=0):
    """Uniform gain that brings channel values to a target output level.

    Arguments:
        chan18: complex channel values (any shape) at the FFT output scale,
            for example the chan18_double of a few frames, restricted to the
            channels of interest.
        target_rms: wanted rms of each of I and Q at the 8-bit output.
        req_shift: REQ_SHIFT in use.

    Returns:
        The 16-bit gain, clamped to 1 to 65,535.
    """
    chan18 = np.asarray(chan18, dtype=np.complex128)
    rms = np.sqrt(np.mean(np.abs(chan18) ** 2) / 2.0)
    if rms == 0.0:
        raise ValueError("channel values have no power")
    gain = round(target_rms * 2.0 ** (GAIN_FRAC_BITS + req_shift) / rms)
    return int(min(max(gain, 1), (1 << GAIN_W) - 1))


@dataclass
class Frame:
    """One channelizer frame as it leaves the requantizer.

    Attributes:
        number: frame number, counted from reset over every computed frame.
        mode_index: m, the frame index within its mode (negative for the
            first invalid frames after a mode change).
        M: channel count of the frame's mode.
        epoch: mode epoch, 0 after reset, plus 1 at every mode change.
        chan18_double: (2, M) complex, the double-precision FFT output
            (X polarization row 0, Y row 1), or None when the window reads
            history from before the mode change.
        chan8: (2, M) integer-valued complex requantizer output computed
            from chan18_double, or None as above.
        fft_in: (2, M) integer-valued complex FFT input v_m[n] (filter
            output after the circular shift), or None as above.
        flags: dict with keys invalid, gap, pfb_sat, fft_sat, req_sat.
            Each is True or False, or None when the model cannot decide
            (fft_sat and req_sat near a limit, everything but invalid on a
            frame that reads old history).
        counts: dict with pfb_sat and req_sat, the complex samples clamped
            in the frame (None when undecided).
    """

    number: int
    mode_index: int
    M: int
    epoch: int
    chan18_double: np.ndarray
    chan8: np.ndarray
    fft_in: np.ndarray
    flags: dict
    counts: dict = field(default_factory=dict)


class Channelizer:
    """Channelizer configuration of one mode, with the frame arithmetic.

    Arguments:
        M: channel count (one of SIZES).
        coef18: the 6M stored prototype taps h[n], n < 6M, 18-bit signed.
        gains: M unsigned 16-bit gains g(c), or None for 256 (unity) on
            every channel.
        pfb_shift: PFB_SHIFT (0 to 15).
        fft_scale: CHAN_SCALE register value ([1:0] radix-3 shift, bit 2 + s
            for radix-2 stage s).
        req_shift: REQ_SHIFT (0 to 15).
    """

    def __init__(self, M, coef18, gains=None, pfb_shift=0, fft_scale=0, req_shift=0):
        if M not in SIZES:
            raise ValueError(f"unsupported channel count {M}")
        coef18 = np.asarray(coef18, dtype=np.int64)
        if coef18.shape != (6 * M,):
            raise ValueError(f"need {6 * M} coefficients, got {coef18.shape}")
        limit = 1 << (COEF_W - 1)
        if coef18.min() < -limit or coef18.max() >= limit:
            raise ValueError("coefficient outside 18 bits")
        if gains is None:
            gains = np.full(M, 1 << GAIN_FRAC_BITS, dtype=np.int64)
        gains = np.asarray(gains, dtype=np.int64)
        if gains.shape != (M,) or gains.min() < 0 or gains.max() >= 1 << GAIN_W:
            raise ValueError("need M unsigned 16-bit gains")
        self.M = M
        self.D = hop(M)
        self.coef18 = coef18
        self.taps = np.concatenate([coef18, coef18[::-1]]).reshape(TAPS, M)
        self.gains = gains
        self.pfb_shift = int(pfb_shift)
        self.fft_scale = int(fft_scale)
        self.req_shift = int(req_shift)

    def shift(self, m):
        """Circular shift s = mD mod M of frame m."""
        return (m * self.D) % self.M

    def filter(self, x, m):
        """Bit-exact filter output y_p(m) of one polarization.

        Arguments:
            x: integer-valued complex samples of the mode's stream, holding
                at least samples mD to mD + 12M - 1.
            m: frame index, m >= 0.

        Returns:
            (y, clamped): y is the integer-valued complex array of M branch
            outputs, clamped a boolean array marking complex samples where
            either part saturated.
        """
        start = m * self.D
        window = np.asarray(x[start:start + TAPS * self.M])
        if window.shape[0] != TAPS * self.M:
            raise ValueError(f"frame {m} needs samples up to {start + TAPS * self.M}")
        window = window.reshape(TAPS, self.M)
        real = np.rint(window.real).astype(np.int64)
        imag = np.rint(window.imag).astype(np.int64)
        acc_real = (self.taps * real).sum(axis=0)
        acc_imag = (self.taps * imag).sum(axis=0)
        out_real, sat_real = saturate(round_shift(acc_real, self.pfb_shift), PFB_W)
        out_imag, sat_imag = saturate(round_shift(acc_imag, self.pfb_shift), PFB_W)
        return out_real + 1j * out_imag, sat_real | sat_imag

    def fft_input(self, y, m):
        """FFT input v_m[n] = y_((n - s) mod M)(m)."""
        return np.roll(np.asarray(y), self.shift(m), axis=-1)

    def transform(self, v):
        """Double-precision channel values 2^-S FFT(v)."""
        return cfft.fft_double(v, self.M, self.fft_scale)

    def frame(self, x, y, m, number=0, epoch=0, invalid=False, gap=False):
        """Compute frame m of a mode from its X and Y sample streams."""
        return self.frames(x, y, [m], [number], epoch, [invalid], [gap])[0]

    def frames(self, x, y, ms, numbers, epoch=0, invalids=None, gaps=None):
        """Compute the frames ``ms`` of a mode at once, each as ``frame`` would.

        The frames are computed in chunks of whole arrays, which gives the
        same values as one frame at a time in a fraction of the time.
        """
        ms = np.asarray(ms, dtype=np.int64)
        invalids = [False] * len(ms) if invalids is None else invalids
        gaps = [False] * len(ms) if gaps is None else gaps
        chunk = max(1, (1 << 16) // self.M)
        result = []
        for first in range(0, len(ms), chunk):
            chosen = ms[first:first + chunk]
            fft_in, pfb_counts = self._fft_inputs(x, y, chosen)
            chan18 = self.transform(fft_in)
            chan8, req_sats, req_counts = requantize_frames(chan18, self.gains, self.req_shift)
            verdicts = cfft.row_sat_verdicts(fft_in.reshape(-1, self.M), self.M, self.fft_scale)
            for index, m in enumerate(chosen.tolist()):
                pair = verdicts[2 * index:2 * index + 2]
                if True in pair:
                    fft_sat = True
                elif None in pair:
                    fft_sat = None
                else:
                    fft_sat = False
                req_sat = req_sats[index]
                flags = {
                    "invalid": bool(invalids[first + index]),
                    "gap": bool(gaps[first + index]),
                    "pfb_sat": pfb_counts[index] > 0,
                    "fft_sat": fft_sat,
                    "req_sat": req_sat,
                }
                counts = {"pfb_sat": pfb_counts[index],
                          "req_sat": req_counts[index] if req_sat is not None else None}
                result.append(Frame(numbers[first + index], m, self.M, epoch, chan18[index], chan8[index],
                                    fft_in[index], flags, counts))
        return result

    def _fft_inputs(self, x, y, ms):
        """FFT inputs (F, 2, M) of frames ``ms`` and the clamped complex samples of each."""
        span = TAPS * self.M
        starts = ms * self.D
        index = starts[:, None] + np.arange(span)
        rows = []
        clamped = np.zeros(len(ms), dtype=np.int64)
        for samples in (x, y):
            samples = np.asarray(samples)
            if len(ms) and starts.max() + span > samples.shape[0]:
                raise ValueError(f"frame {int(ms.max())} needs samples up to {int(starts.max()) + span}")
            window = samples[index].reshape(len(ms), TAPS, self.M)
            real = np.rint(window.real).astype(np.int64)
            imag = np.rint(window.imag).astype(np.int64)
            acc_real = (self.taps * real).sum(axis=1)
            acc_imag = (self.taps * imag).sum(axis=1)
            out_real, sat_real = saturate(round_shift(acc_real, self.pfb_shift), PFB_W)
            out_imag, sat_imag = saturate(round_shift(acc_imag, self.pfb_shift), PFB_W)
            clamped += (sat_real | sat_imag).sum(axis=1)
            branch = out_real + 1j * out_imag
            shifted = (np.arange(self.M)[None, :] - (starts % self.M)[:, None]) % self.M
            rows.append(np.take_along_axis(branch, shifted, axis=1))
        return np.stack(rows, axis=1), clamped.tolist()

    def frame_count(self, nsamples):
        """Frames of a running mode whose windows lie within nsamples samples."""
        if nsamples < TAPS * self.M:
            return 0
        return (nsamples - TAPS * self.M) // self.D + 1

    def run(self, x, y, first_number=0):
        """Frames of a contiguous stream that starts at reset.

        Arguments:
            x, y: integer-valued complex int8 sample streams of equal length,
                sample 0 being the first accepted after reset.
            first_number: number of the first frame.

        Returns:
            A list of Frame for m = 0, 1, ... as long as the window lies in
            the stream. No frame is invalid or gapped.
        """
        x = np.asarray(x)
        y = np.asarray(y)
        if x.shape != y.shape:
            raise ValueError("X and Y streams differ in length")
        return [
            self.frame(x, y, m, number=first_number + m)
            for m in range(self.frame_count(x.shape[0]))
        ]


@dataclass
class Beats:
    """ADC beats of both polarizations, one entry per clock.

    Attributes:
        x_valid, y_valid: boolean arrays (N,).
        x_count, y_count: sample counts (N,), as Python ints modulo 2^64
            (object or uint64 arrays).
        x_data, y_data: integer-valued complex arrays (N, 3), sample 0 the
            earliest of the beat.
    """

    x_valid: np.ndarray
    y_valid: np.ndarray
    x_count: np.ndarray
    y_count: np.ndarray
    x_data: np.ndarray
    y_data: np.ndarray

    def __len__(self):
        return len(self.x_valid)

    def copy(self):
        return Beats(
            self.x_valid.copy(),
            self.y_valid.copy(),
            self.x_count.copy(),
            self.y_count.copy(),
            self.x_data.copy(),
            self.y_data.copy(),
        )


def make_beats(x, y, start_count=0):
    """Contiguous beats of two sample streams, every beat valid.

    The stream lengths must be equal multiples of 3. Counts start at
    ``start_count`` and step by 3.
    """
    x = np.asarray(x)
    y = np.asarray(y)
    if x.shape != y.shape or x.shape[0] % BEAT_SAMPLES:
        raise ValueError("streams must have equal lengths, a multiple of 3")
    nbeats = x.shape[0] // BEAT_SAMPLES
    counts = np.array(
        [(start_count + BEAT_SAMPLES * beat) & COUNT_MASK for beat in range(nbeats)], dtype=object
    )
    valid = np.ones(nbeats, dtype=bool)
    return Beats(
        valid,
        valid.copy(),
        counts,
        counts.copy(),
        x.reshape(nbeats, BEAT_SAMPLES).astype(np.complex128),
        y.reshape(nbeats, BEAT_SAMPLES).astype(np.complex128),
    )


def insert_idle(beats, at, count):
    """Copy of ``beats`` with ``count`` clocks of no valid before beat ``at``."""
    zeros = np.zeros(count, dtype=bool)
    idle_counts = np.zeros(count, dtype=object)
    idle_data = np.zeros((count, BEAT_SAMPLES), dtype=np.complex128)

    def splice(array, filler):
        return np.concatenate([array[:at], filler, array[at:]])

    return Beats(
        splice(beats.x_valid, zeros),
        splice(beats.y_valid, zeros),
        splice(beats.x_count, idle_counts),
        splice(beats.y_count, idle_counts),
        splice(beats.x_data, idle_data),
        splice(beats.y_data, idle_data),
    )


def jump_count(beats, at, delta):
    """Copy of ``beats`` with ``delta`` added to both counts from beat ``at`` on."""
    result = beats.copy()
    for counts in (result.x_count, result.y_count):
        for index in range(at, len(counts)):
            counts[index] = (int(counts[index]) + delta) & COUNT_MASK
    return result


def drop_polarization(beats, at, pol):
    """Copy of ``beats`` with beat ``at`` valid on one polarization only.

    ``pol`` names the polarization that loses its valid, 'x' or 'y'.
    """
    result = beats.copy()
    if pol == "x":
        result.x_valid[at] = False
    else:
        result.y_valid[at] = False
    return result


@dataclass
class IngestResult:
    """What the ingest does with a beat sequence.

    Attributes:
        accepted: indices of accepted beats.
        gap_before: boolean per accepted beat, True when it is a gap.
        gap_count: gap events (GAP_COUNT).
        onepol_count: one-polarization beats dropped (ONEPOL_COUNT).
        gap_log: list of (expected, seen X count) per gap, the last entry
            being GAP_EXP and GAP_SEEN.
    """

    accepted: np.ndarray
    gap_before: np.ndarray
    gap_count: int
    onepol_count: int
    gap_log: list


def ingest(beats):
    """Acceptance and count checks of a beat sequence.

    A beat is accepted when both valids are high. The first accepted beat
    sets the expected count and is never a gap. A later accepted beat is a
    gap when either count differs from the previous accepted X count plus 3,
    or when a one-polarization beat came since the previous accepted beat.
    """
    x_valid = np.asarray(beats.x_valid, dtype=bool)
    y_valid = np.asarray(beats.y_valid, dtype=bool)
    accepted = np.flatnonzero(x_valid & y_valid).astype(np.int64)
    onepol = x_valid != y_valid
    x_count = np.array([int(beats.x_count[index]) & COUNT_MASK for index in accepted], dtype=np.uint64)
    y_count = np.array([int(beats.y_count[index]) & COUNT_MASK for index in accepted], dtype=np.uint64)

    # Compare each accepted beat with the one before, counts modulo 2^64
    onepol_seen = np.cumsum(onepol)
    gap_before = np.zeros(len(accepted), dtype=bool)
    expected = x_count[:-1] + np.uint64(BEAT_SAMPLES)
    if len(accepted) > 1:
        pending = onepol_seen[accepted[1:]] != onepol_seen[accepted[:-1]]
        gap_before[1:] = pending | (x_count[1:] != expected) | (y_count[1:] != expected)
    gap_log = [(int(expected[index - 1]), int(x_count[index])) for index in np.flatnonzero(gap_before)]
    return IngestResult(
        accepted,
        gap_before,
        len(gap_log),
        int(onepol.sum()),
        gap_log,
    )


@dataclass
class ModeChange:
    """A channelizer mode change in a beat sequence.

    Attributes:
        beat: index in the beat sequence of the first beat of the new mode.
            The accepted samples of the old mode before it must fill whole
            hop rows (see change_beat).
        config: the Channelizer of the new mode.
        first_hop: k, the new hop at whose end the first new frame starts
            (k >= 3, mode frame k - 15, 12 invalid frames), or None for a
            start like reset (first frame is mode frame 0, none invalid).
    """

    beat: int
    config: Channelizer
    first_hop: int = MIN_FIRST_HOP


def change_beat(beats, commit_beat, M, mode_start_beat=0):
    """Beat index where a commit seen at beat ``commit_beat`` takes effect.

    The change lands at the end of the hop row in progress, or at once if
    the mode has accepted no sample yet. When the accepted beats of the mode
    before ``commit_beat`` fill whole hop rows exactly, no row is in
    progress and the change lands at ``commit_beat``.

    Arguments:
        beats: the Beats sequence.
        commit_beat: first beat index at which the commit is in force.
        M: channel count of the old mode.
        mode_start_beat: first beat index of the old mode.
    """
    valid = beats.x_valid & beats.y_valid
    done = int(valid[mode_start_beat:commit_beat].sum())
    per_hop = hop_beats(M)
    if done % per_hop == 0:
        return commit_beat
    target = (done // per_hop + 1) * per_hop
    count = done
    for index in range(commit_beat, len(beats)):
        if valid[index]:
            count += 1
            if count == target:
                return index + 1
    raise ValueError("the stream ends before the hop row in progress fills")


@dataclass
class ModeRun:
    """One mode's part of a stream.

    Attributes:
        config: the Channelizer in force.
        epoch: mode epoch.
        first_beat: index of the mode's first beat.
        x, y: the mode's accepted samples (its sample stream).
        gaps: sample numbers a of the mode where a gap lies before sample a.
        first_index: mode index of the first computed frame.
        last_index: mode index of the last computed frame.
        invalid_until: frames with a mode index below this are invalid.
        ended: True when a later mode change ended the mode.
    """

    config: Channelizer
    epoch: int
    first_beat: int
    x: np.ndarray
    y: np.ndarray
    gaps: np.ndarray
    first_index: int
    last_index: int
    invalid_until: int
    ended: bool


@dataclass
class StreamResult:
    """Everything the channelizer model predicts for a beat sequence.

    Attributes:
        frames: every computed Frame in order (the RTL's frame numbers).
        modes: ModeRun per mode, the reset mode first.
        ingest: the IngestResult.
        pfb_sat_count: expected PFB_SAT_COUNT, or None when undecided.
        frame_count: expected FRAME_COUNT.
    """

    frames: list
    modes: list
    ingest: IngestResult
    pfb_sat_count: int
    frame_count: int


def gap_frames(gaps, m, M):
    """True when frame m's window holds samples from both sides of a gap."""
    D = hop(M)
    start = m * D
    gaps = np.asarray(gaps)
    return bool(np.any((gaps > start) & (gaps < start + TAPS * M)))


def run_stream(beats, config, mode_changes=(), compute=True):
    """Model a beat sequence with gaps, one-polarization beats and mode changes.

    Arguments:
        beats: Beats from reset on.
        config: the Channelizer in force after reset.
        mode_changes: ModeChange list in beat order.
        compute: False to skip the frame arithmetic (frame list, flags
            other than pfb_sat, and numbering only).

    Returns:
        A StreamResult. Frames are numbered from 0 at reset through every
        mode. A frame whose window reads history from before its mode
        (mode index below 0) has no content and only its invalid flag set
        to True; its other flags are None.
    """
    result = ingest(beats)
    accepted = result.accepted
    changes = sorted(mode_changes, key=lambda change: change.beat)

    # Split the accepted beats into modes
    bounds = [0] + [change.beat for change in changes] + [len(beats)]
    configs = [config] + [change.config for change in changes]
    first_hops = [None] + [change.first_hop for change in changes]
    modes = []
    for index, current in enumerate(configs):
        low, high = bounds[index], bounds[index + 1]
        chosen = (accepted >= low) & (accepted < high)
        rows = accepted[chosen]
        x = beats.x_data[rows].reshape(-1)
        y = beats.y_data[rows].reshape(-1)
        gaps = BEAT_SAMPLES * np.flatnonzero(result.gap_before[chosen])
        ended = index + 1 < len(configs)
        nsamples = x.shape[0]
        if ended and nsamples % current.D:
            raise ValueError(
                f"mode change at beat {high} is not on a hop boundary of M = {current.M}"
            )
        k = first_hops[index]
        if k is None:
            first_index = 0
            invalid_until = 0
        else:
            if k < MIN_FIRST_HOP:
                raise ValueError(f"first hop {k} below {MIN_FIRST_HOP}")
            first_index = k - (WINDOW_HOPS - 1)
            invalid_until = first_index + INVALID_FRAMES
        if ended:
            last_index = nsamples // current.D - (WINDOW_HOPS + 1)
        else:
            last_index = current.frame_count(nsamples) - 1
        modes.append(
            ModeRun(current, index, low, x, y, gaps, first_index, last_index, invalid_until, ended)
        )

    # Number and compute the frames
    frames = []
    number = 0
    pfb_total = 0
    for mode in modes:
        current = mode.config
        computed = {}
        if compute:
            ms = list(range(max(mode.first_index, 0), mode.last_index + 1))
            first_number = number + len(range(mode.first_index, 0))
            batch = current.frames(mode.x, mode.y, ms, [first_number + k for k in range(len(ms))], mode.epoch,
                                   [m < mode.invalid_until for m in ms],
                                   [gap_frames(mode.gaps, m, current.M) for m in ms])
            computed = dict(zip(ms, batch))
        for m in range(mode.first_index, mode.last_index + 1):
            invalid = m < mode.invalid_until
            if m < 0:
                flags = {
                    "invalid": True,
                    "gap": None,
                    "pfb_sat": None,
                    "fft_sat": None,
                    "req_sat": None,
                }
                counts = {"pfb_sat": None, "req_sat": None}
                frames.append(Frame(number, m, current.M, mode.epoch, None, None, None, flags, counts))
                pfb_total = None
            else:
                gap = gap_frames(mode.gaps, m, current.M)
                if compute:
                    frame = computed[m]
                else:
                    flags = {
                        "invalid": invalid,
                        "gap": gap,
                        "pfb_sat": None,
                        "fft_sat": None,
                        "req_sat": None,
                    }
                    frame = Frame(number, m, current.M, mode.epoch, None, None, None, flags, {})
                frames.append(frame)
                if pfb_total is not None and compute:
                    pfb_total += frame.counts["pfb_sat"]
            number += 1
    if not compute:
        pfb_total = None
    return StreamResult(frames, modes, result, pfb_total, number)
