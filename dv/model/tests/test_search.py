"""Search path model tests against direct implementations."""

import math
import sys

import numpy as np
from common import Checks

from cor_model import channelizer, prototype, search


def direct_integrate(power, invalid, nf, nt):
    count = power.shape[0] // nt
    channels = power.shape[1] // nf
    result = np.zeros((count, channels), dtype=power.dtype)
    excise = np.zeros(count, dtype=bool)
    for t in range(count):
        for c in range(channels):
            total = 0
            for j in range(nt):
                for i in range(nf):
                    total += power[t * nt + j, c * nf + i]
            result[t, c] = total
        excise[t] = any(invalid[t * nt + j] for j in range(nt))
    return result, excise


def direct_normalize(samples, excise, k, zero_dm):
    """Integer normalizer written from the register-level rules with plain loops."""
    count, channels = samples.shape
    out = np.zeros((count, channels), dtype=np.int64)
    for c in range(channels):
        m = 0
        v = 0
        valid = False
        for t in range(count):
            if excise[t]:
                if t == 0:
                    valid = False
                continue
            x = int(samples[t, c])
            d = x - (m >> 8)
            if t == 0 or not valid:
                m, v, valid = x << 8, 0, True
                continue
            if t >= 2 ** k and v > 0:
                e = (len(bin(v)) - 3) // 2
                i = (v * 64) // 4 ** e
                r = math.floor(65536 / math.sqrt((i + 0.5) / 64) + 0.5)
                magnitude = (abs(d) * r + 2 ** (11 + e)) // 2 ** (12 + e)
                out[t, c] = min(max(magnitude if d >= 0 else -magnitude, -128), 127)
            m += ((x << 8) - m) >> k
            v += (d * d - v) >> k
    if zero_dm:
        for t in range(count):
            if excise[t]:
                continue
            total = sum(int(v) for v in out[t])
            offset = math.floor(abs(total) / channels + 0.5)
            offset = -offset if total < 0 else offset
            out[t] = [min(max(int(v) - offset, -128), 127) for v in out[t]]
    return out


def direct_ring_byte(t, c, channels, base=0):
    # Tile r at base + (r mod 1,024) x C x 16, beat g at + 64 g, byte 16 j + s
    tile = (t // 16) % 1024
    beat = c // 4
    return base + tile * channels * 16 + 64 * beat + 16 * (c % 4) + t % 16


def direct_boxcar(series, cfg, blocks):
    """Boxcar of consecutive blocks with plain loops and the integer statistics rule."""
    ndm = series.shape[0]
    shift = cfg.box_shift
    peaks = []
    for d in range(ndm):
        history = [0] * 127
        mean = 0
        var = 0
        for b in range(blocks):
            x = [int(v) for v in series[d, 256 * b:256 * b + 256]]
            y = [min(max((256 * value - mean + 2 ** (shift + 7)) // 2 ** (shift + 8), -32768), 32767)
                 for value in x]
            joined = history + y
            for row in range(4):
                best = None
                for index in range(8):
                    width = 1 << index
                    top = None
                    where = None
                    for j in range(64):
                        t = 127 + 64 * row + j
                        total = sum(joined[t - i] for i in range(width))
                        if top is None or total > top:
                            top, where = total, j
                    if var > 0:
                        value = top * 2 ** (shift + 8) / math.sqrt(var * width)
                        snr = min(math.floor(max(value, 0) * 256), 65535)
                    else:
                        snr = 0
                    if best is None or snr > best[0]:
                        best = (snr, index, 256 * b + 64 * row + where)
                if b >= cfg.warmup and best[0] > 0 and best[0] >= cfg.snr_thresh:
                    peaks.append((b, d, best[2], best[1], best[0]))
            history = joined[-127:]
            s1 = sum(x)
            block_var = 256 * sum(v * v for v in x) - s1 * s1
            if b < max(cfg.warmup, 1):
                mean, var = s1, block_var
            else:
                mean += (s1 - mean) // 2 ** cfg.box_stat_log2
                var += (block_var - var) // 2 ** cfg.box_stat_log2
    return sorted(peaks)


def test_detector(checks, rng):
    M = 64
    chan = rng.integers(-(1 << 17), 1 << 17, size=(12, 2, M, 2))
    chan = chan[..., 0] + 1j * chan[..., 1]
    power = search.stokes_i_int(chan)
    direct = np.array([[sum(int(chan[f, p, k].real) ** 2 + int(chan[f, p, k].imag) ** 2 for p in range(2)) >> 12
                        for k in range(M)] for f in range(12)])
    checks.check("integer Stokes I is the truncated exact power", np.array_equal(power, direct))
    scaled = search.stokes_i_scaled(chan)
    checks.check("scaled Stokes I is 2^-12 of the power and truncates to the integer",
                 np.array_equal(np.floor(scaled).astype(np.int64), direct)
                 and np.allclose(scaled * 4096, (np.abs(chan) ** 2).sum(axis=1)))

    invalid = np.zeros(12, dtype=bool)
    invalid[5] = True
    for nf, nt in ((1, 1), (4, 3), (16, 2), (2, 5)):
        samples, excise = search.integrate(power, invalid, nf, nt)
        expect, expect_excise = direct_integrate(power, invalid, nf, nt)
        checks.check(f"integration N_f {nf} N_t {nt}", np.array_equal(samples, expect)
                     and np.array_equal(excise, expect_excise), f"{samples.shape}")

    # Integrate channelizer frames from F0
    M = 256
    unit = channelizer.Channelizer(M, prototype.design(M)[0], pfb_shift=8, fft_scale=0x3FFF)
    count = 12 * M + 19 * unit.D
    x = rng.integers(-60, 60, count) + 1j * rng.integers(-60, 60, count)
    y = rng.integers(-60, 60, count) + 1j * rng.integers(-60, 60, count)
    frames = unit.run(x, y)
    start = 3
    frames[start + 5].flags["gap"] = True
    samples, excise = search.detect(frames[start:], 4, 2)
    values = np.stack([frame.chan18_double for frame in frames])
    ok = samples.shape == (8, M // 4)
    for t in range(8):
        for c in range(M // 4):
            cells = values[start + 2 * t:start + 2 * t + 2, :, 4 * c:4 * c + 4]
            ok &= abs(samples[t, c] - (np.abs(cells) ** 2).sum() / 4096) <= 1e-9 * samples[t, c]
    checks.check("instance samples integrate frames F0 + t N_t on", ok and excise.tolist() == [
        False, False, True, False, False, False, False, False])
    whole, _ = search.detect(frames[start:], 4, 2, integer=True)
    cells = search.stokes_i_int(np.rint(values[start:start + 16]))
    checks.check("integer detector sums truncated cells", np.array_equal(
        whole, cells.reshape(8, 2, M // 4, 4).sum(axis=(1, 3))))

    big = np.full((4, 16), (1 << 31), dtype=np.int64)
    samples, _ = search.integrate(big, np.zeros(4, dtype=bool), 4, 4)
    checks.check("power sums saturate at 32 bits", int(samples.max()) == (1 << 32) - 1)


def test_normalizer(checks, rng):
    count, channels = 300, 16
    samples = rng.gamma(4.0, 500.0, size=(count, channels)).round()
    excise = rng.random(count) < 0.05
    for k, zero_dm in ((0, False), (3, False), (5, True), (8, False)):
        out, _ = search.normalize(samples, excise, k, zero_dm=zero_dm)
        expect = direct_normalize(samples, excise, k, zero_dm)
        checks.check(f"normalizer k {k} zero-DM {zero_dm}", np.array_equal(out, expect),
                     f"{int(np.abs(out - expect).max())} max difference")
    excise_first = excise.copy()
    excise_first[0] = True
    out, _ = search.normalize(samples, excise_first, 2)
    checks.check("an excised first sample delays the seed", np.array_equal(
        out, direct_normalize(samples, excise_first, 2, False)) and not out[:4].any())
    out, _ = search.normalize(samples, excise, 4)
    checks.check("no output while t < 2^k", not out[:16].any() and out[16:].any())
    checks.check("excised samples are written as 0", not out[excise].any() and excise.any())
    checks.check("output stays in 8 bits", out.min() >= -128 and out.max() <= 127)

    # Reach a steady level, then check the scale on a step of one deviation
    steady = np.full((400, 1), 1000.0) + rng.normal(0, 10.0, size=(400, 1))
    _, state = search.normalize(steady, np.zeros(400, dtype=bool), 5, integer=False)
    step = state.mean + np.sqrt(state.var)
    value, _ = search.normalize(step[None, :], np.zeros(1, dtype=bool), 5, integer=False, state=state)
    checks.check("one deviation maps to the scale 16", abs(float(value[0, 0]) - 16.0) < 1e-9)

    # Continue a split run from its state
    whole, _ = search.normalize(samples, excise, 4)
    first, state = search.normalize(samples[:100], excise[:100], 4)
    second, _ = search.normalize(samples[100:], excise[100:], 4, state=state)
    checks.check("normalizer state carries across calls", np.array_equal(whole, np.vstack([first, second])))


def test_ring(checks, rng):
    channels = 48
    count = 16 * 1030
    out = rng.integers(-128, 128, size=(count, channels))
    image = search.ring_image(out)
    direct = bytearray(16 * channels * 1024)
    for t in range(count):
        for c in range(channels):
            direct[direct_ring_byte(t, c, channels)] = int(out[t, c]) & 0xFF
    checks.check("ring layout matches the tile and beat rule after a wrap", image == direct)
    back = search.ring_samples(image, channels, np.arange(count - 16384, count))
    checks.check("ring read back gives the last 16,384 samples", np.array_equal(back, out[count - 16384:]))
    checks.check("tile 1,024 wraps onto tile 0",
                 search.ring_address(16 * 1024, 5, channels) == search.ring_address(0, 5, channels))
    checks.check("record address follows the ring", search.record_address(3, channels, 0x1000)
                 == 0x1000 + 16384 * channels + 960)
    checks.check("window size of ring and records", search.window_bytes(256, 64) == 256 * 16384 + 64 * 320)

    # Check burst rules of a tile write
    channels = 1024
    base = 0x100000
    tile = 5
    start = base + 16 * channels * tile
    good = [(start + 64 * 64 * n, 64) for n in range(4)]
    checks.check("64-beat page bursts cover a tile", not search.check_tile_bursts(good, tile, channels, base))
    crossing = [(start + 64 * 8, 64)] + [(start, 8)] + [(start + 64 * 72, 184)]
    checks.check("a page-crossing burst is reported", any("crosses" in p for p in
                 search.check_tile_bursts(crossing, tile, channels, base)))
    short = good[:3]
    checks.check("a missing beat is reported", bool(search.check_tile_bursts(short, tile, channels, base)))


def test_dedispersion(checks, rng):
    M = 256
    table = search.unit_table(M)
    checks.check("delay table is 0 at the top and monotonic", table[0] < 200 and np.all(np.diff(table) >= 0)
                 and table[-1] > 65000)

    # Compute delays with plain integers
    for nf in (1, 2, 16):
        cfg = search.SearchConfig(ndm=37, dm0=int(rng.integers(0, 20000)), dm_step=int(rng.integers(0, 2049)), nf=nf)
        delay = search.delays(cfg, table)
        direct = [[((cfg.dm0 + d * cfg.dm_step) * int(table[c * nf + nf // 2]) + (1 << 23)) >> 24
                   for c in range(M // nf)] for d in range(cfg.ndm)]
        checks.check(f"delays N_f {nf}", np.array_equal(delay, np.array(direct)))
        checks.check(f"delays N_f {nf} monotonic in d and within D_max",
                     np.all(np.diff(delay, axis=0) >= 0) and delay.max() <= search.delay_max(cfg))
    cfg = search.SearchConfig(ndm=1, dm0=1048464)
    checks.check("delay reaches 4,096 at B 1,048,464 and U 65,535",
                 int(search.delays(cfg, np.array([65535]))[0, 0]) == 4096
                 and int(search.delays(search.SearchConfig(ndm=1, dm0=1048463), np.array([65535]))[0, 0]) == 4095)

    # Walk the ring image directly
    channels = 32
    count = 2048
    cfg = search.SearchConfig(ndm=20, dm0=300, dm_step=2048, nf=8)
    table = search.unit_table(8 * channels)
    delay = search.delays(cfg, table)
    out = rng.integers(-128, 128, size=(count, channels))
    image = search.ring_image(out)
    flat = np.frombuffer(bytes(image), dtype=np.int8)
    block = 3
    series = search.dedisperse(out, delay, block)
    direct = np.array([[sum(int(flat[direct_ring_byte(t + int(delay[d, c]), c, channels)]) for c in range(channels))
                        for t in range(256 * block, 256 * block + 256)] for d in range(cfg.ndm)])
    checks.check("dedispersed sums match the ring contents", np.array_equal(series, direct))
    zero = np.zeros_like(out, dtype=bool)
    zero[256 * block:256 * block + 256, 7] = True
    flagged = search.dedisperse(out, delay, block, sk_zero=zero)
    lost = np.array([[int(out[t + int(delay[d, 7]), 7]) if zero[t + int(delay[d, 7]), 7] else 0
                      for t in range(256 * block, 256 * block + 256)] for d in range(cfg.ndm)])
    checks.check("SK-flagged samples read as 0", np.array_equal(flagged, series - lost))
    full = np.full((256, 4096), 127)
    wide = search.dedisperse(full, np.zeros((1, 4096), dtype=np.int64), 0)
    checks.check("full-scale sum of 4,096 channels fits 20 bits", int(wide.max()) == 127 * 4096)

    # Fit job windows in T row tiles
    fits = True
    worst = 0
    for _ in range(200):
        cfg = search.SearchConfig(ndm=int(rng.integers(1, 200)), dm0=int(rng.integers(0, 300000)),
                                  dm_step=int(rng.integers(0, 2049)), nf=int(rng.choice([1, 2, 4])))
        if search.bottom_delay(cfg, cfg.ndm - 1) >= 4096 << 8:
            continue
        for first, size in search.jobs(cfg.ndm):
            tiles = search.window_tiles(cfg, table, int(rng.integers(0, 100)), first, size)
            worst = max(worst, int(tiles.max()) - search.tiles_per_window(cfg))
            fits &= int(tiles.max()) <= search.tiles_per_window(cfg)
    checks.check("job windows never exceed T row tiles", fits, f"closest {worst} tiles")
    cfg = search.SearchConfig(ndm=64, dm0=0, dm_step=2048)
    tiles = search.window_tiles(cfg, np.array([65535]), 0, 0, 64)
    checks.check("a 64-trial window at the largest step spans 63 x 8 + 256 samples",
                 int(tiles[0]) == (63 * 8 + 256) // 16 + 1, f"{int(tiles[0])} tiles")

    # Check job split and drain order
    sizes_ok = True
    for ndm in range(1, 2049):
        sizes = search.job_sizes(ndm)
        if (sum(sizes) != ndm or len(sizes) != math.ceil(ndm / 64) or max(sizes) > 64
                or max(sizes) - min(sizes) > 1 or sizes != sorted(sizes, reverse=True)):
            sizes_ok = False
    checks.check("jobs of nearly equal size for every N_DM", sizes_ok)
    checks.check("65 trials make 33 and 32", search.job_sizes(65) == [33, 32])
    checks.check("2,048 trials make 32 jobs of 64", search.job_sizes(2048) == [64] * 32)
    order = search.drain_order(65)
    checks.check("drain order is job, DM, row, part",
                 len(order) == 65 * 16 and order[0] == (0, 0, 0, 0) and order[16] == (0, 1, 0, 0)
                 and order[33 * 16] == (1, 33, 0, 0) and order == sorted(order))


def test_boxcar(checks, rng):
    ndm = 3
    blocks = 4
    cfg = search.SearchConfig(ndm=ndm, box_shift=1, warmup=1, snr_thresh=3 << 8, box_stat_log2=2)
    series = rng.normal(0, 200, size=(ndm, 256 * blocks)).round().astype(np.int64) + 50
    series[1, 256 * 2 + 40:256 * 2 + 48] += 500
    series[2, 256 * 3 + 200] += 1500
    state = search.boxcar_state(ndm)
    peaks = []
    for b in range(blocks):
        events, _, _ = search.boxcar_block(series[:, 256 * b:256 * b + 256], b, cfg, state)
        peaks.extend((p.block, p.dm, p.sample, p.width_log2, p.snr) for p in events if p.kind == search.PEAK)
    expect = direct_boxcar(series, cfg, blocks)
    same = len(peaks) == len(expect) and all(
        mine[:4] == theirs[:4] and abs(mine[4] - theirs[4]) <= 1 for mine, theirs in zip(sorted(peaks), expect))
    checks.check("boxcar peaks match the direct sums", same and len(peaks) > 0,
                 f"{len(peaks)} peaks, {len(expect)} direct")
    cfg = search.SearchConfig(ndm=ndm, box_shift=2, warmup=3, snr_thresh=3 << 8, box_stat_log2=3)
    state = search.boxcar_state(ndm)
    late = []
    for b in range(blocks):
        events, _, _ = search.boxcar_block(series[:, 256 * b:256 * b + 256], b, cfg, state)
        late.extend((p.block, p.dm, p.sample, p.width_log2, p.snr) for p in events if p.kind == search.PEAK)
        if b == cfg.warmup - 1:
            # Check that the last warm-up block alone gives the statistics
            last = series[:, 256 * b:256 * b + 256]
            s1 = last.sum(axis=1)
            seeded = np.array_equal(state.mean, s1) and np.array_equal(
                state.var, 256 * (last * last).sum(axis=1) - s1 * s1)
    checks.check("the last warm-up block seeds the statistics alone", seeded)
    expect = direct_boxcar(series, cfg, blocks)
    checks.check("every warm-up block seeds the statistics again",
                 [item[:4] for item in sorted(late)] == [item[:4] for item in expect] and len(late) > 0
                 and all(abs(mine[4] - theirs[4]) <= 1 for mine, theirs in zip(sorted(late), expect)),
                 f"{len(late)} peaks, {len(expect)} direct")
    checks.check("the wide pulse is found at width 8",
                 any(p[1] == 1 and p[3] == 3 and p[2] == 256 * 2 + 47 for p in peaks))
    checks.check("the narrow pulse is found at width 1", any(p[1] == 2 and p[3] == 0 and p[2] == 256 * 3 + 200
                                                             for p in peaks))

    # Check warm-up and event order
    cfg = search.SearchConfig(ndm=2, warmup=2, snr_thresh=0)
    state = search.boxcar_state(2)
    data = rng.normal(0, 50, size=(2, 256 * 3)).round().astype(np.int64)
    counts = []
    for b in range(3):
        events, _, _ = search.boxcar_block(data[:, 256 * b:256 * b + 256], b, cfg, state)
        counts.append(sum(p.kind == search.PEAK for p in events))
        kinds = [p.kind for p in events]
    checks.check("no peak during the warm-up", counts[:2] == [0, 0] and counts[2] == 8, f"{counts}")
    checks.check("events end each DM and the block", kinds[-1] == search.BLOCK_END
                 and kinds.count(search.DM_END) == 2 and kinds[4] == search.DM_END)

    # Break ties by width, then sample
    cfg = search.SearchConfig(ndm=1, warmup=0, snr_thresh=0)
    state = search.boxcar_state(1)
    state.var[:] = 1 << 16
    state.blocks = 1
    flat = np.zeros((1, 256), dtype=np.int64)
    flat[0, 10] = 4
    flat[0, 30] = 4
    events, snr, _ = search.boxcar_block(flat, 0, cfg, state)
    first = [p for p in events if p.kind == search.PEAK][0]
    checks.check("tie goes to width 1 and the earlier sample", first.width_log2 == 0 and first.sample == 10
                 and first.snr == 4 * 256, f"{first}")
    checks.check("S/N saturates at all ones", int(search.snr_code(300.0)) == 0xFFFF)


def peak(block, dm, sample, width_log2, snr):
    return search.Peak(search.PEAK, block, dm, sample, width_log2, snr)


def test_sifter(checks, rng):
    cfg = search.SearchConfig(dm_tol=2, time_tol=4, width_tol=1, block_quota=3, dump_thresh=9 << 8)
    sifter = search.Sifter(cfg)
    events = [
        peak(0, 10, 100, 2, 1500), peak(0, 10, 200, 0, 1300), search.Peak(search.DM_END, 0, 10),
        peak(0, 11, 103, 3, 2600), peak(0, 12, 204, 0, 1400), search.Peak(search.DM_END, 0, 12),
        peak(0, 13, 110, 3, 1800), search.Peak(search.DM_END, 0, 13),
        peak(0, 14, 300, 0, 1000), search.Peak(search.DM_END, 0, 14),
        search.Peak(search.DM_END, 0, 15), search.Peak(search.DM_END, 0, 16),
        search.Peak(search.BLOCK_END, 0, 16),
    ]
    result = sifter.run(events)
    summary = [(c.sample, c.dm, c.width_log2, c.snr, c.peaks, c.dm_extent) for c in result.candidates]
    checks.check("peaks cluster in DM, time and width", summary == [
        (204, 12, 0, 1400, 2, 2), (103, 11, 3, 2600, 3, 3), (300, 14, 0, 1000, 1, 0)], f"{summary}")
    checks.check("a trigger for the candidate at the dump threshold", [c.snr for c in result.triggers] == [2600])

    # Split on width tolerance
    sifter = search.Sifter(cfg)
    result = sifter.run([peak(0, 5, 100, 0, 900), peak(0, 5, 100, 3, 950), search.Peak(search.BLOCK_END, 0, 5)])
    checks.check("width factor 8 with tolerance 2 splits", len(result.candidates) == 2)

    # Probe time and DM edges
    cfg = search.SearchConfig(dm_tol=2, time_tol=4, width_tol=1, block_quota=255)
    sifter = search.Sifter(cfg)
    sifter.run([peak(0, 3, 100, 0, 900), peak(0, 3, 96, 0, 800), peak(0, 3, 200, 0, 900), peak(0, 3, 205, 0, 800)])
    checks.check("a widened interval touching the cluster joins it", [c.peaks for c in sifter.open] == [2, 1, 1])
    cfg = search.SearchConfig(dm_tol=2, time_tol=0, block_quota=255)
    sifter = search.Sifter(cfg)
    for n in range(16):
        sifter.event(peak(0, 10, 1000 * n, 0, 2000 + n))
    sifter.event(search.Peak(search.DM_END, 0, 11))
    still = len(sifter.open)
    sifter.event(search.Peak(search.DM_END, 0, 12))
    sifter.event(peak(0, 13, 99999, 0, 100))
    checks.check("clusters close when the sweep passes last DM plus D_tol",
                 still == 16 and len(sifter.result.candidates) == 16 and len(sifter.open) == 1)

    # Open a 17th cluster
    cfg = search.SearchConfig(dm_tol=0, time_tol=0, block_quota=255)
    sifter = search.Sifter(cfg)
    for n in range(16):
        sifter.event(peak(0, 0, 1000 * n, 0, 2000 + n if n != 7 else 100))
    sifter.event(peak(0, 0, 99999, 0, 3000))
    checks.check("the weakest open cluster closes first", len(sifter.result.candidates) == 1
                 and sifter.result.candidates[0].snr == 100 and len(sifter.open) == 16)

    # Reuse a freed slot and break ties on the slot
    cfg = search.SearchConfig(dm_tol=1, time_tol=100, width_tol=3, block_quota=255)
    sifter = search.Sifter(cfg)
    sifter.event(peak(0, 0, 100, 0, 900))
    sifter.event(peak(0, 0, 1000, 0, 900))
    sifter.event(peak(0, 1, 2000, 0, 900))
    sifter.event(search.Peak(search.DM_END, 0, 1))
    sifter.event(peak(0, 2, 2200, 0, 900))
    sifter.event(peak(0, 2, 2100, 0, 900))
    layout = [cluster and (cluster.first, cluster.peaks) for cluster in sifter.slots[:3]]
    checks.check("a new cluster takes the lowest free slot and a peak joins the lowest matching slot",
                 layout == [(2100, 2), None, (2000, 1)], f"{layout}")
    cfg = search.SearchConfig(dm_tol=0, time_tol=4, block_quota=255)
    sifter = search.Sifter(cfg)
    for n in range(16):
        sifter.event(peak(0, 0, 1000 * n, 0, 500 if n in (3, 9) else 2000))
    sifter.event(peak(0, 0, 99999, 0, 3000))
    checks.check("a tie for the weakest closes the lowest slot",
                 [c.sample for c in sifter.result.candidates] == [3000] and sifter.slots[3].best.sample == 99999
                 and sifter.slots[9].best.sample == 9000)

    # Fill the quota and the queue
    cfg = search.SearchConfig(dm_tol=0, time_tol=0, block_quota=5)
    queue = search.CandidateQueue()
    sifter = search.Sifter(cfg, queue=queue)
    total = 0
    for block in range(60):
        for n in range(8):
            sifter.event(peak(block, n, 10 * n, 0, 1000 + n))
            total += 1
        sifter.event(search.Peak(search.BLOCK_END, block, 7))
    result = sifter.result
    checks.check("quota keeps 5 a block", result.quota_drops == 60 * 3 and len(result.candidates) == total)
    checks.check("queue keeps 256 and counts the rest", queue.level() == 256 and result.queue_drops == 300 - 256
                 and queue.drops == result.queue_drops)
    popped = [queue.pop() for _ in range(256)]
    checks.check("queue keeps order", popped == result.queued and queue.pop() is None)

    # Count random peaks in candidates
    cfg = search.SearchConfig(dm_tol=int(rng.integers(0, 4)), time_tol=8, width_tol=1, block_quota=255)
    sifter = search.Sifter(cfg, queue=search.CandidateQueue(10 ** 6))
    count = 0
    for block in range(10):
        for d in range(64):
            for _ in range(int(rng.integers(0, 4))):
                sifter.event(peak(block, d, 256 * block + int(rng.integers(0, 256)), int(rng.integers(0, 8)),
                                  int(rng.integers(256, 4000))))
                count += 1
            sifter.event(search.Peak(search.DM_END, block, d))
        sifter.event(search.Peak(search.BLOCK_END, block, 63))
    checks.check("every peak lands in exactly one candidate",
                 sum(c.peaks for c in sifter.result.candidates) == count and not sifter.open, f"{count} peaks")
    cfg = search.SearchConfig(nt=4, dm0=1000, dm_step=300)
    span = search.trigger_span(search.Candidate(500, 10, 3, 0, 1, 0), cfg, 7000, 20, 30, 768, 16)
    checks.check("trigger span from F(t - w + 1) - pre to F(t) + (ceil(B/256) + 1) N_t + post",
                 span == (8952, 9098, -(-146 * 3072 // 65536) + 1),
                 f"{span}")
    words = search.candidate_words(search.Candidate((5 << 32) + 7, 1234 & 0x7FF, 5, 0x1A80, 3, 9))
    checks.check("candidate head words", words == (7, 5, (1234 & 0x7FF) | (5 << 11) | (0x1A80 << 16), 3 | (9 << 16)))


def main():
    checks = Checks("search")
    rng = np.random.default_rng(21)
    print("[search] detector", flush=True)
    test_detector(checks, rng)
    print("[search] normalizer", flush=True)
    test_normalizer(checks, rng)
    print("[search] ring layout", flush=True)
    test_ring(checks, rng)
    print("[search] dedispersion", flush=True)
    test_dedispersion(checks, rng)
    print("[search] boxcar", flush=True)
    test_boxcar(checks, rng)
    print("[search] sifter", flush=True)
    test_sifter(checks, rng)
    return checks.finish()


if __name__ == "__main__":
    sys.exit(main())
