"""Dispersed pulse generator and search pipeline."""

from dataclasses import dataclass

import numpy as np

from . import search

# Channel value deviation per real part, about 2^10 of the 18-bit range
NOISE_SIGMA = 1024.0


@dataclass
class Pulse:
    """A dispersed pulse in instance samples.

    Attributes:
        dm: DM in trials of the configuration's grid (may be fractional).
        sample: first instance sample of the pulse at the top of the band.
        width: width in instance samples.
        snr: matched-filter S/N of the pulse over every channel.
    """

    dm: float
    sample: int
    width: int
    snr: float


@dataclass
class Recovery:
    """Strongest boxcar output of a run."""

    dm: int
    sample: int
    width_log2: int
    snr: float
    block: int


def pulse_delays(cfg, table, dm):
    """Pulse delay in instance samples of every channelizer channel, rounded half up."""
    bottom = search.bottom_delay(cfg, 0) + dm * cfg.dm_step
    units = np.asarray(table, dtype=np.float64) / (1 << search.UFRAC_W)
    return search.round_half_up(bottom * units / (1 << search.DELAY_FRAC_BITS))


def excess(cfg, M, pulse):
    """Fractional power rise of a pulse cell for the pulse's S/N.

    Stokes I of one channelizer cell is the sum of two exponential powers,
    so an instance sample has mean over deviation sqrt(2 N_f N_t), and the
    rise rho gives S/N = rho sqrt(2 N_f N_t w C).
    """
    cells = cfg.nf * cfg.nt
    return pulse.snr / np.sqrt(2.0 * cells * pulse.width * cfg.channels(M))


def pulse_fft_values(cfg, M, table, pulse, samples, rng, sigma=NOISE_SIGMA):
    """Integer-valued channel values (F, 2, M) of noise with one pulse.

    Both polarizations are complex Gaussian with deviation sigma per part,
    rounded to integers and clamped to 18 bits. Every cell of the pulse
    has its amplitude raised by sqrt(1 + rho).
    """
    frames = samples * cfg.nt
    shape = (frames, 2, M)
    values = rng.normal(0.0, sigma, shape) + 1j * rng.normal(0.0, sigma, shape)
    gain = np.ones((frames, M))
    first = (pulse.sample + pulse_delays(cfg, table, pulse.dm)) * cfg.nt
    frame = np.arange(frames)[:, None]
    inside = (frame >= first[None, :]) & (frame < first[None, :] + pulse.width * cfg.nt)
    gain[inside] = np.sqrt(1.0 + excess(cfg, M, pulse))
    values = values * gain[:, None, :]
    limit = (1 << 17) - 1
    real = np.clip(np.rint(values.real), -limit - 1, limit)
    imag = np.clip(np.rint(values.imag), -limit - 1, limit)
    return real + 1j * imag


def pulse_power(cfg, M, table, pulse, samples, rng, level=1024.0):
    """Detector output (T, C) with one pulse, drawn directly as gamma variates.

    A faster stand-in for pulse_fft_values at the instance-sample level. The
    pulse delay of an instance channel is that of its middle channel.
    """
    channels = cfg.channels(M)
    shape = 2 * cfg.nf * cfg.nt
    scale = np.full((samples, channels), level)
    first = pulse.sample + pulse_delays(cfg, table, pulse.dm)[cfg.nf // 2::cfg.nf]
    t = np.arange(samples)[:, None]
    inside = (t >= first[None, :]) & (t < first[None, :] + pulse.width)
    scale[inside] *= 1.0 + excess(cfg, M, pulse)
    return rng.gamma(shape, scale)


def run_search(samples, excise, cfg, table, integer=True):
    """Normalizer, dedispersion and boxcar over every complete block.

    Arguments:
        samples: (T, C) detector output from F0 on.
        excise: (T,) excised samples.

    Returns:
        (events, best): the boxcar events of every block in drain order, and
        the Recovery of the largest S/N after the warm-up, over every trial,
        row and width.
    """
    out, _ = search.normalize(samples, excise, cfg.norm_log2, integer=integer, zero_dm=cfg.zero_dm)
    delay = search.delays(cfg, table)
    blocks = (out.shape[0] - int(delay.max())) // search.BLOCK
    state = search.boxcar_state(cfg.ndm, integer=integer)
    events = []
    best = None
    for block in range(blocks):
        series = search.dedisperse(out, delay, block)
        block_events, snr, place = search.boxcar_block(series, block, cfg, state, integer=integer)
        events.extend(block_events)
        if block < cfg.warmup:
            continue
        index = np.unravel_index(int(np.argmax(snr)), snr.shape)
        value = float(snr[index])
        if integer:
            value /= 1 << search.SNR_FRAC_BITS
        if best is None or value > best.snr:
            best = Recovery(int(index[0]), int(place[index]), int(index[2]), value, block)
    return events, best


def search_fft_values(chan, invalid, cfg, table, integer=True):
    """Full search of channel values (F, 2, M), from the detector on."""
    if integer:
        power = search.stokes_i_int(chan)
    else:
        power = search.stokes_i_scaled(chan)
    samples, excise = search.integrate(power, invalid, cfg.nf, cfg.nt)
    return run_search(samples, excise, cfg, table, integer=integer)
