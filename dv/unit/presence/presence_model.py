import numpy as np
from scipy.special import erfc

WARM_WINDOWS = 8
POWER_SHIFT = 10
FLOOR_FRAC = 12


def window_log2(pres_window):
    return min(max(pres_window, 4), 14)


def latency(pres_window):
    return (2 << window_log2(pres_window)) + 16


def presence(samples, pres_window, pres_floor, thresh, hyst, ratios=None):
    """Bit-true decisions. samples: (i, q) rows. Returns (sample index, new state) transitions.

    If ratios is a list, (sample index, window power over floor) is appended at every decision.
    """
    w = window_log2(pres_window)
    size = 1 << w
    off = max(thresh - hyst, 0)
    y = np.asarray(samples, dtype=np.int64).reshape(-1, 2)
    padded = np.vstack([np.zeros((3, 2), dtype=np.int64), y])
    s = padded[3:] + padded[2:-1] + padded[1:-2] + padded[:-3]
    power = (s[:, 0] * s[:, 0] + s[:, 1] * s[:, 1]) >> POWER_SHIFT
    count = len(power) // size
    sums = power[:count * size].reshape(count, size).sum(axis=1)
    warm = 0
    floor = 0
    present = False
    changes = []
    for k in range(count):
        n = (k + 1) * size - 1
        avg = int(sums[k]) >> (w - 4)
        if warm < WARM_WINDOWS:
            warm += 1
            floor = avg << FLOOR_FRAC
            continue
        level = avg << 4
        floor_int = floor >> FLOOR_FRAC
        if ratios is not None:
            ratios.append((n, level / 16 / max(floor_int, 1)))
        new = level >= off * floor_int if present else level >= thresh * floor_int
        if not present and not new:
            floor += ((avg << FLOOR_FRAC) - floor) >> pres_floor
        if new != present:
            changes.append((n, new))
        present = new
    return changes


def gmsk(rng, nbits, sps, bt=0.25):
    """Unit-amplitude precoded GMSK at sps samples per bit (sps need not be an integer)."""
    d = rng.choice([-1, 1], nbits)
    k = np.arange(nbits)
    a = ((-1) ** k) * d * np.roll(d, 1)
    a[0] = d[0]
    # integrated frequency pulse on a fine grid, span of four bits each side
    step = 1 / 64
    t = np.arange(-4, 4, step)
    c = 2 * np.pi * bt / np.sqrt(np.log(2))
    g = 0.5 * (erfc(-c * (t + 0.5) / np.sqrt(2)) - erfc(-c * (t - 0.5) / np.sqrt(2))) / 2
    q = np.cumsum(g) * step
    q /= q[-1]
    n = int(nbits * sps)
    ts = np.arange(n) / sps
    phase = np.zeros(n)
    for kk in range(nbits):
        rel = ts - kk
        inside = (rel >= -4) & (rel < 4)
        phase[inside] += a[kk] * np.interp(rel[inside], t, q)
        phase[rel >= 4] += a[kk]
    return np.exp(1j * np.pi / 2 * phase)


def band_noise(rng, n):
    """Complex noise of unit in-band density, low-passed to 0.42 of the sample rate."""
    taps = np.sinc(0.84 * (np.arange(63) - 31)) * 0.84 * np.blackman(63)
    w = (rng.normal(size=n + 62) + 1j * rng.normal(size=n + 62)) / np.sqrt(2)
    return np.convolve(w, taps, "valid")
