#!/usr/bin/env python3
"""Stimulus and expected values for tb_timing: Farrow accuracy, the detectors and a closed GMSK timing loop."""
import sys
from pathlib import Path

import numpy as np
from scipy.special import erf

OUT = Path(sys.argv[1])
OUT.mkdir(parents=True, exist_ok=True)
RNG = np.random.default_rng(7)
FRAC = 2**30

# FARROW ACCURACY
# Band-limited complex noise at up to 8 samples per bit, cubic Lagrange at exact positions.
N_IN = 6000
RATIOS = [1.0, 1.37, 2.0, 0.93]
N_OUT = 2500
START = 4


def lagrange(x, pos):
    base = np.floor(pos).astype(int)
    f = pos - base
    xm1, x0, x1, x2 = x[base - 1], x[base], x[base + 1], x[base + 2]
    return (xm1 * (-f * (f - 1) * (f - 2) / 6) + x0 * ((f + 1) * (f - 1) * (f - 2) / 2)
            + x1 * (-(f + 1) * f * (f - 2) / 2) + x2 * ((f + 1) * f * (f - 1) / 6))


spec = np.fft.fft(RNG.normal(size=N_IN) + 1j * RNG.normal(size=N_IN))
freqs = np.fft.fftfreq(N_IN)
spec[np.abs(freqs) > 0.11] = 0
sig = np.fft.ifft(spec)
sig *= 1500 / np.max(np.abs(np.concatenate([sig.real, sig.imag])))
xi = np.round(sig.real).astype(int)
xq = np.round(sig.imag).astype(int)
np.savetxt(OUT / "farrow_in.txt", np.c_[xi, xq], fmt="%d")

with open(OUT / "farrow_exp.txt", "w") as fh:
    for ratio in RATIOS:
        fixed = int(round(ratio * FRAC))
        pos = START + np.arange(N_OUT) * fixed / FRAC
        yi = 8 * lagrange(xi.astype(float), pos)
        yq = 8 * lagrange(xq.astype(float), pos)
        fh.write(f"{fixed} {N_OUT}\n")
        for a, b in zip(yi, yq):
            fh.write(f"{a:.3f} {b:.3f}\n")

# GMSK MODEL
OS = 64
BT = 0.25
N_BITS = 6000


def freq_pulse():
    t = (np.arange(-2 * OS, 2 * OS) + 0.5) / OS
    k = np.pi * BT * np.sqrt(2 / np.log(2))
    g = 0.5 * (erf(k * (t + 0.5)) - erf(k * (t - 0.5)))
    return g / g.sum()


def c0_pulse(t):
    """Laurent main pulse for h = 0.5, L = 4, t in bit periods."""
    gp = freq_pulse()
    q = np.concatenate([[0.0], np.cumsum(gp) * 0.5])
    tq = np.arange(len(q)) / OS

    def qf(tt):
        return np.interp(tt, tq, q, left=0.0, right=0.5)

    def s(tt):
        out = np.zeros_like(tt)
        m1 = (tt >= 0) & (tt < 4)
        out[m1] = np.sin(np.pi * qf(tt[m1]))
        m2 = (tt >= 4) & (tt < 8)
        out[m2] = np.sin(np.pi / 2 - np.pi * qf(tt[m2] - 4))
        return out

    c = np.ones_like(t)
    for i in range(4):
        c = c * s(t + i)
    c[(t < 0) | (t > 5)] = 0
    return c


d = 1 - 2 * RNG.integers(0, 2, N_BITS)
alpha = d * np.roll(d, 1) * (-1) ** np.arange(N_BITS)
up = np.zeros(N_BITS * OS)
up[::OS] = alpha
phase = np.pi / 2 * np.cumsum(np.convolve(up, freq_pulse())[: N_BITS * OS])
fine_t = np.arange(N_BITS * OS) / OS  # in bits


def sample(times_bits, carrier):
    ph = np.interp(times_bits, fine_t, phase)
    return np.exp(1j * (ph + carrier))


# C0 taps at four samples per bit, Q1.14 with unit DC gain
taps = c0_pulse(np.arange(21) / 4.0)
taps = taps / taps.sum()
taps_q = np.round(taps * 2**14).astype(int)
np.savetxt(OUT / "c0_taps.txt", taps_q, fmt="%d")

# Float replica of the loop detector on ideally timed 4-sps samples
AMP = 1400.0
CARRIER = 0.9


def detector_mean(offset_bits, amp=AMP, coef=None, shift=14):
    t = 40 + offset_bits + np.arange(4 * (N_BITS - 120)) / 4.0
    x = 8 * amp * sample(t, CARRIER)
    coef = taps_q if coef is None else coef
    y = np.convolve(x, coef[::-1] / 2**shift)[20:]  # y[n] centred on x[n+10]
    r = y * y / 2**15
    n = np.arange(40, len(r) - 40, 4)
    e = np.real(np.conj(r[n - 2]) * (r[n] - r[n - 4])) / 2**8
    return e.mean(), np.mean(np.abs(y) ** 2)


def c0_output(offset_bits, amp=AMP, coef=None, shift=14, derotate=0.0):
    t = 40 + offset_bits + np.arange(4 * (N_BITS - 120)) / 4.0
    x = 8 * amp * sample(t, CARRIER) * np.exp(-1j * derotate)
    coef = taps_q if coef is None else coef
    return np.convolve(x, coef[::-1] / 2**shift)[20:]


def arm_parity(y, n):
    """0 when the I arm carries the bits at even strobes of n, from the arm energies."""
    ys = y[n]
    k = np.arange(n.size)
    even = np.abs(ys.real[k % 2 == 0]).sum() + np.abs(ys.imag[k % 2 == 1]).sum()
    odd = np.abs(ys.imag[k % 2 == 0]).sum() + np.abs(ys.real[k % 2 == 1]).sum()
    return 0 if even > odd else 1


def arm_terms(yi, yq, n, i_arm):
    """Active-arm Gardner terms as the RTL forms them, on integer C0 samples."""
    def arm(back):
        return np.where(i_arm, yi[n - back], yq[n - back])
    e = (arm(4) * (arm(0) - arm(8))) >> 15
    return np.clip(e, -32768, 32767)


def arm_mean(offset_bits, **kw):
    """Mean active-arm term at I-arm and at Q-arm strobes, float, carrier removed."""
    y = c0_output(offset_bits, derotate=CARRIER, **kw)
    n = np.arange(40, len(y) - 40, 4)
    i_arm = (np.arange(n.size) + arm_parity(y, n)) % 2 == 0
    e = np.where(i_arm, y.real[n - 4], y.imag[n - 4]) * (np.where(i_arm, y.real[n] - y.real[n - 8],
                                                                   y.imag[n] - y.imag[n - 8])) / 2**15
    return e[i_arm].mean(), e[~i_arm].mean()


def arm_slope(zero, **kw):
    """Slope of the active-arm detector per output sample at each arm, at the square-law zero."""
    hi = arm_mean(zero + 0.02, **kw)
    lo = arm_mean(zero - 0.02, **kw)
    return [(a - b) / 0.04 / 4 for a, b in zip(hi, lo)]


def stable_zero(**kw):
    """Detector zero with positive slope, its slope per output sample and the C0 output power."""
    grid = np.linspace(-0.5, 0.5, 81)
    curve = np.array([detector_mean(g, **kw)[0] for g in grid])
    i = np.where((curve[:-1] < 0) & (curve[1:] >= 0))[0][0]
    zero = grid[i] - curve[i] * (grid[i + 1] - grid[i]) / (curve[i + 1] - curve[i])
    slope = (detector_mean(zero + 0.02, **kw)[0] - detector_mean(zero - 0.02, **kw)[0]) / 0.04
    return zero, slope / 4, detector_mean(zero, **kw)[1]


tau0, kd, power = stable_zero()
kd_arm = arm_slope(tau0)


def gains(blt, kd, zeta=0.707):
    theta = blt / (zeta + 1 / (4 * zeta))
    den = 1 + 2 * zeta * theta + theta**2
    kp_tot = 4 * zeta * theta / den
    ki_tot = 4 * theta**2 / den
    return kp_tot / kd, ki_tot / (4 * kd)


def encode(value, offset):
    for shift in range(32):
        mant = value * 2 ** (offset + shift)
        if mant >= 127.5:
            return int(round(mant)), shift
    return 255, 31


BLT = 0.005
BLT_TRACK = 0.0025
BLT_TRACK_RECEIVER = 0.001
SPS = 4.6 * (1 + 2e-4)
START_BITS = 60.37
N_LOOP = int((N_BITS - 200) * SPS)
t_in = START_BITS + np.arange(N_LOOP) / SPS


def write_loop(stem, amp, zero, slope, c0_power, coef=None, shift=14, blt_track=BLT_TRACK):
    """Ring samples and loop settings of one closed-loop run at 4.6 samples per bit, 200 ppm fast."""
    kp, ki = gains(BLT, slope)
    kp_m, kp_s = encode(kp, 14)
    ki_m, ki_s = encode(ki, 22)
    slope_arm = float(np.mean(arm_slope(zero, amp=amp, coef=coef, shift=shift)))
    kpt_m, kpt_s = encode(gains(blt_track, slope_arm)[0], 14)
    kit_m, kit_s = encode(gains(blt_track, slope_arm)[1], 22)
    x_in = amp * sample(t_in, CARRIER)
    np.savetxt(OUT / f"{stem}_in.txt", np.c_[np.round(x_in.real), np.round(x_in.imag)].astype(int), fmt="%d")
    # The replica's C0 output n is centred on sample n + 10, two and a half bits later, so the
    # loop settles with bit instants at the detector zero plus 2.5 modulo one bit.
    bit_phase = (zero + 2.5) % 1.0
    first = np.ceil(START_BITS - bit_phase)
    t0_samples = (first + bit_phase - START_BITS) * SPS
    ratio_nominal = int(round(4.6 / 4 * FRAC))
    # Bit b peaks at the C0 output at t = b + 2.5 + zero, so bit instant j of the bench is bit
    # first + j - floor(zero + 2.5). Its arm follows the replica's parity on absolute bit indices.
    y = c0_output(zero, amp=amp, coef=coef, shift=shift, derotate=CARRIER)
    n = np.arange(40, len(y) - 40, 4)
    arm_phase = int(first - np.floor(zero + 2.5) + arm_parity(y, n) + 50) % 2
    cos_q = int(round(np.cos(CARRIER) * 2**14))
    sin_q = int(round(np.sin(CARRIER) * 2**14))
    with open(OUT / f"{stem}_cfg.txt", "w") as fh:
        fh.write(f"{ratio_nominal} {kp_m} {kp_s} {ki_m} {ki_s} {N_LOOP}\n")
        fh.write(f"{t0_samples:.6f} {SPS:.9f}\n")
        fh.write(f"{kpt_m} {kpt_s} {kit_m} {kit_s} {arm_phase} {cos_q} {sin_q}\n")
    print(f"{stem}: zero {zero:.4f} bit, Kd {slope:.1f} LSB per output sample, power {c0_power:.0f}")
    print(f"{stem}: Kp {kp_m}*2^-(14+{kp_s}), Ki {ki_m}*2^-(22+{ki_s}), ratio {ratio_nominal}")
    print(f"{stem}: active arm Kd {slope_arm:.1f}, Kp {kpt_m}*2^-(14+{kpt_s}), Ki {kit_m}*2^-(22+{kit_s})")


write_loop("loop", AMP, tau0, kd, power)
# The replay check runs with the track bandwidth of the receiver, with which the delivery pass
# stays near its start long enough for the check to see it.
write_loop("loop_replay", AMP, tau0, kd, power, blt_track=BLT_TRACK_RECEIVER)

# AGC TARGET LEVEL
# Ring samples at the AGC target of 512 through the carrier's default C0 taps (centre tap 0.5 in
# Q1.15), as in the full receiver. The C0 output then reaches about 11,600 LSB rms.
C0_DEFAULT = np.array([0, 5, 49, 265, 978, 2639, 5476, 9155, 12807, 15438, 16384])
C0_DEFAULT = np.concatenate([C0_DEFAULT, C0_DEFAULT[-2::-1]])
np.savetxt(OUT / "c0_taps_default.txt", C0_DEFAULT, fmt="%d")
AMP_TARGET = 512.0
target_zero = stable_zero(amp=AMP_TARGET, coef=C0_DEFAULT, shift=15)
write_loop("loop_target", AMP_TARGET, *target_zero, coef=C0_DEFAULT, shift=15)
write_loop("loop_replay_target", AMP_TARGET, *target_zero, coef=C0_DEFAULT, shift=15,
           blt_track=BLT_TRACK_RECEIVER)

# ACTIVE-ARM DETECTOR
# Integer C0 samples with the carrier removed at three timing offsets, fed straight to a second
# bgm_ted. Every term must match arm_terms bit for bit, and the mean terms per arm give the slope
# and its sign at each arm. Samples flagged ovr or parity and one rewind check the zeroed and
# restarted terms.
OFFSETS = [-0.1, 0.0, 0.1]
N_TED = 2400
with open(OUT / "ted_in.txt", "w") as f_in, open(OUT / "ted_exp.txt", "w") as f_exp:
    for k, off in enumerate(OFFSETS):
        y = c0_output(tau0 + off, derotate=CARRIER)[:N_TED + 48]
        yi = np.clip(np.round(y.real), -32768, 32767).astype(np.int64)
        yq = np.clip(np.round(y.imag), -32768, 32767).astype(np.int64)
        n_all = np.arange(40, len(y) - 40, 4)
        strobe = np.zeros(len(yi), dtype=int)
        strobe[n_all] = 1
        arm = np.zeros(len(yi), dtype=int)
        arm[n_all] = ((np.arange(n_all.size) + arm_parity(y, n_all)) % 2 == 0).astype(int)
        ovr = np.zeros(len(yi), dtype=int)
        ovr[600:607] = 1
        parity = np.zeros(len(yi), dtype=int)
        parity[1800:1840] = 1
        rewind = np.zeros(len(yi), dtype=int)
        rewind[0] = 1
        rewind[1201] = 1
        # A strobe term needs eight earlier samples since the last rewind and none flagged ovr.
        last_rw = np.maximum.accumulate(np.where(rewind == 1, np.arange(len(yi)), 0))
        bad = ovr.astype(bool)
        for m in range(len(yi)):
            f_in.write(f"{yi[m]} {yq[m]} {strobe[m]} {arm[m]} {ovr[m]} {rewind[m]} {parity[m]}\n")
            if strobe[m] and m - 8 >= last_rw[m] and m >= 8:
                e = int(arm_terms(yi, yq, np.array([m]), np.array([arm[m] == 1]))[0])
                zeroed = bad[m] or bad[m - 4] or bad[m - 8] or parity[m]
                f_exp.write(f"{k} {arm[m]} {0 if zeroed else e} {int(zeroed)}\n")
    hi = arm_mean(tau0 + OFFSETS[-1])
    lo = arm_mean(tau0 + OFFSETS[0])
    wide = [(a - b) / (OFFSETS[-1] - OFFSETS[0]) / 4 for a, b in zip(hi, lo)]
    with open(OUT / "ted_cfg.txt", "w") as fh:
        fh.write(f"{len(OFFSETS)} {N_TED + 48} {wide[0]:.3f} {wide[1]:.3f}\n")
    slope = arm_slope(tau0)
    lo, hi = tau0 - 0.1, tau0 + 0.1
    for _ in range(20):
        mid = 0.5 * (lo + hi)
        lo, hi = (mid, hi) if sum(arm_mean(mid)) < 0 else (lo, mid)
    print(f"active arm: slope {slope[0]:.1f} (I) and {slope[1]:.1f} (Q) LSB per output sample, zero at "
          f"{0.5 * (lo + hi):.4f} bit against {tau0:.4f} bit for the square-law detector")


# CARRIER PHASE ERROR
# The active-arm slope against a static carrier phase error, relative to none.
def arm_slope_rotated(phase):
    y_ref = c0_output(tau0, derotate=CARRIER)
    n = np.arange(40, len(y_ref) - 40, 4)
    parity = arm_parity(y_ref, n)

    def mean_term(offset):
        y = c0_output(offset, derotate=CARRIER + phase)
        i_arm = (np.arange(n.size) + parity) % 2 == 0
        e = np.where(i_arm, y.real[n - 4], y.imag[n - 4]) * np.where(
            i_arm, y.real[n] - y.real[n - 8], y.imag[n] - y.imag[n - 8])
        return e.mean()
    return mean_term(tau0 + 0.02) - mean_term(tau0 - 0.02)


base = arm_slope_rotated(0.0)
print("active arm: slope at a carrier phase error of " + ", ".join(
    f"{deg} deg {arm_slope_rotated(np.deg2rad(deg)) / base:.2f}" for deg in (10, 20, 30, 45, 60)))
