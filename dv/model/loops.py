import functools

import numpy as np

import gmsk

SPS = 4
# Slope of the every-sample detector near lock relative to the per-bit one. The clean slope from
# detector_gains() is taken at 3 degrees, where the curve is nearly flat. Noise at 5 to 30 dB
# smooths it, and a fit over +-8 degrees then gives 0.53 to 0.67 of the per-bit slope.
EVERY_SLOPE_NEAR_LOCK = 0.60
PULL_ZETA = 1.0  # damping of the every-sample pull-in loop


def pi_gains(bl_t, zeta, detector_gain):
    """Proportional and integral gains of a second-order loop through the bilinear transform.

    bl_t is the noise bandwidth times the update interval. The NCO or Farrow gain is 1, so the
    results are in correction units per detector unit.
    """
    theta = bl_t / (zeta + 0.25 / zeta)
    denom = 1.0 + 2.0 * zeta * theta + theta * theta
    kp = 4.0 * zeta * theta / denom / detector_gain
    ki = 4.0 * theta * theta / denom / detector_gain
    return kp, ki


def noise_bandwidth(kp, ki, detector_gain):
    """B_L times the update interval of the closed loop, from its impulse response."""
    g1 = kp * detector_gain
    g2 = ki * detector_gain
    n = int(50.0 / max(g2, 1e-12) ** 0.5) + 1000
    h = np.zeros(n)
    phase = 0.0
    integ = 0.0
    for i in range(n):
        err = (1.0 if i == 0 else 0.0) - phase
        integ += g2 * err
        phase += g1 * err + integ
        h[i] = phase
    return 0.5 * float(np.sum(h * h))


def squared_gardner(z, strobes):
    """Gardner detector on the squared C0 output at the given strobe samples, positive when late."""
    r = z * z
    return np.real(np.conj(r[strobes - 2]) * (r[strobes] - r[strobes - 4]))


def arm_gardner(z, strobes, i_arm):
    """Gardner detector on the active arm, one arm symbol (two bits) apart, positive when late."""
    def arm(offset):
        return np.where(i_arm, z.real[strobes - offset], z.imag[strobes - offset])
    return -arm(4) * (arm(8) - arm(0))


def _clean_c0_output(nbits=4000, seed=1):
    rng = np.random.default_rng(seed)
    d = gmsk.bits_to_symbols(rng.integers(0, 2, nbits))
    a = gmsk.precode(d)
    t = np.arange(nbits * SPS) / SPS
    s = gmsk.modulate(a, t, 1.0, 0.0)
    c0 = gmsk.c0_pulse(SPS)
    c0 = c0 / c0.sum()
    z = np.convolve(s, c0, mode="full")[:s.size]
    return z, d


@functools.lru_cache(maxsize=None)
def detector_gains():
    """Slopes at zero error of the detectors, and the C0 output scale they assume.

    Returns the every-sample and per-bit Costas slopes (per radian), the squared-signal and
    active-arm timing slopes (per 4-sps sample of late timing) and the mean symbol amplitude of a
    clean unit-amplitude signal at the C0 output, by which the slopes are normalized.
    """
    z, _ = _clean_c0_output()
    z = z[200:-200]
    best = None
    for phase in range(SPS):
        for parity in range(2):
            zs = z[phase::SPS]
            k = np.arange(zs.size)
            i_arm = ((k + parity) % 2) == 0
            energy = np.abs(np.where(i_arm, zs.real, zs.imag)).mean()
            if best is None or energy > best[0]:
                best = (energy, phase, parity)
    amp, phase, parity = best

    rot = 0.05
    zr = z * np.exp(1j * rot) / amp
    every = np.mean(zr.imag * np.sign(zr.real) - zr.real * np.sign(zr.imag)) / rot
    zs = zr[phase::SPS]
    k = np.arange(zs.size)
    i_arm = ((k + parity) % 2) == 0
    per_bit = np.mean(np.where(i_arm, zs.imag * np.sign(zs.real), -zs.real * np.sign(zs.imag))) / rot

    # Timing detectors against late sampling
    step = 0.25
    ted = []
    for shift in (-step, step):
        x = np.arange(z.size) + shift
        zi = (np.interp(x, np.arange(z.size), z.real) + 1j * np.interp(x, np.arange(z.size), z.imag)) / amp
        strobes = np.arange(phase + 2 * SPS, zi.size, SPS)
        i_arm = ((strobes // SPS + parity) % 2) == 0
        ted.append((np.mean(squared_gardner(zi, strobes)), np.mean(arm_gardner(zi, strobes, i_arm))))
    ted_slope = (ted[1][0] - ted[0][0]) / (2.0 * step)
    arm_slope = (ted[1][1] - ted[0][1]) / (2.0 * step)
    return float(every), float(per_bit), float(ted_slope), float(arm_slope), float(amp)
