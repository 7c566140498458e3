import numpy as np
from scipy.special import erfc

SPS = 4
BT = 0.25
L_TRUNC = 4
C0_TAPS = 21
C0_PEAK = 16384  # Q1.15 value of the centre tap


def phase_pulse(t, over=1024):
    """q(t) of the Gaussian frequency pulse, truncated to [0, L*T], q(L*T) = 1/2 (T = 1)."""
    grid = np.arange(-L_TRUNC * over // 2, L_TRUNC * over // 2 + 1) / over
    k = 2 * np.pi * BT / np.sqrt(np.log(2))
    qf = lambda x: 0.5 * erfc(x / np.sqrt(2))
    g = (qf(k * (grid - 0.5)) - qf(k * (grid + 0.5))) / 2
    q = np.cumsum(g) / over
    q = q - q[0]
    q = q * 0.5 / q[-1]
    return np.interp(t - L_TRUNC / 2, grid, q, left=0.0, right=0.5)


def c0_pulse(t):
    """Laurent C0 for h = 1/2, support [0, (L+1)T]."""
    t = np.asarray(t, dtype=float)
    out = np.ones_like(t)
    for i in range(L_TRUNC):
        u = t + i
        s = np.where((u >= 0) & (u < L_TRUNC), np.sin(np.pi * phase_pulse(u)),
                     np.where((u >= L_TRUNC) & (u < 2 * L_TRUNC),
                              np.sin(np.pi * phase_pulse(2 * L_TRUNC - u)), 0.0))
        out = out * s
    return out


def c0_float():
    return c0_pulse(np.arange(C0_TAPS) / SPS)


def c0_q15():
    c = c0_float()
    return np.round(c / c.max() * C0_PEAK).astype(np.int64)


def gmsk(nbits, rng, ebn0_db=None, amp=1.0, phase=0.0, freq=0.0):
    """Precoded GMSK at 4 sps. Returns (d, x) with bit k's C0 peak at sample 4k + 10 after C0."""
    d = rng.choice([-1, 1], nbits)
    a = np.empty(nbits)
    a[0] = d[0]
    a[1:] = d[1:] * d[:-1]
    a = a * np.where(np.arange(nbits) % 2 == 0, 1, -1)
    n = np.arange(nbits * SPS)
    phi = np.zeros(n.size)
    for k in range(nbits):
        span = slice(k * SPS, min(n.size, (k + L_TRUNC) * SPS + 1))
        phi[span] += np.pi * a[k] * phase_pulse(n[span] / SPS - k)
        phi[(k + L_TRUNC) * SPS + 1:] += np.pi * a[k] * 0.5
    # rotate so that even bits land on the I arm
    x = amp * np.exp(1j * (phi - np.pi / 2 + phase + 2 * np.pi * freq * n))
    if ebn0_db is not None:
        n0 = amp ** 2 / 10 ** (ebn0_db / 10)  # Eb = amp^2 * T, T = 4 samples
        sigma = np.sqrt(n0 * SPS / 2)
        x = x + sigma * (rng.standard_normal(n.size) + 1j * rng.standard_normal(n.size))
    return d, x
