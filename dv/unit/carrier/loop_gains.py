#!/usr/bin/env python3
import math
import sys

ZETA = 1 / math.sqrt(2)
SPS = 4
BASE_SHIFT = 24
# The every-sample detector is steep between 5 and 20 degrees and nearly flat at zero on a clean
# signal. Noise smooths this, and from 5 to 30 dB the slope over +-8 degrees is 0.53 to 0.67 K_D.
EVERY_SLOPE = 0.60  # every-sample detector slope per sample, as a share of the per-bit K_D
# Pull-in runs at B_L*T = 0.008 with zeta = 1. At 0.02 the loop runs away at 10 dB and below, and
# with zeta = 0.707 the frequency still overshoots when track starts 150 bits in, which trips the
# excursion detector.
PULL_BL_T = 0.008
PULL_ZETA = 1.0


def to_gain(k):
    """(mant, shift) with k = mant * 2^(24 - shift), mant in 128..255 where the range allows."""
    e = math.floor(math.log2(k))
    shift = BASE_SHIFT + 7 - e
    shift = min(31, max(0, shift))
    mant = round(k / 2 ** (BASE_SHIFT - shift))
    if mant > 255:
        mant, shift = round(mant / 2), shift - 1
    return mant, shift


def design(bl_t, kd, per_bit=True, zeta=ZETA):
    """Register gains for a detector slope kd (LSB of error per radian)."""
    updates = 1 if per_bit else SPS
    theta = bl_t / updates / (zeta + 1 / (4 * zeta))
    den = 1 + 2 * zeta * theta + theta ** 2
    kp_rad = 4 * zeta * theta / den / kd  # radian per error LSB
    ki_rad = 4 * theta ** 2 / den / kd  # radian per update per error LSB
    ki_rad_sample = ki_rad * updates / SPS  # the NCO integrates once per sample
    kp_reg = kp_rad / (2 * math.pi) * 2 ** 32
    ki_reg = ki_rad_sample / (2 * math.pi) * 2 ** 56
    return kp_reg, ki_reg


def design3(bl_t, kd):
    """Per-bit third-order loop: filter b3*w0 + a3*w0^2/s + w0^3/s^2 with w0 = B_L/0.7845."""
    w0 = bl_t / 0.7845
    kp_rad = 2.4 * w0 / kd
    ki_rad = 1.1 * w0 ** 2 / kd
    k3_rad = w0 ** 3 / kd
    return (kp_rad / (2 * math.pi) * 2 ** 32,
            ki_rad / SPS / (2 * math.pi) * 2 ** 56,
            k3_rad / (SPS * SPS * 2 * math.pi) * 2 ** 64)


def noise_bandwidth(bl_t, zeta, delay_bits, n=20000):
    """B_L*T of the linear per-bit loop whose correction lands delay_bits bits after its error."""
    theta = bl_t / (zeta + 1 / (4 * zeta))
    den = 1 + 2 * zeta * theta + theta ** 2
    kp, ki = 4 * zeta * theta / den, 4 * theta ** 2 / den
    err = [0.0] * n
    phase = 0.0
    freq = 0.0
    total = 0.0
    for k in range(n):
        err[k] = (1.0 if k == 0 else 0.0) - phase
        late = err[k - delay_bits] if k >= delay_bits else 0.0
        freq += ki * late
        phase += freq + kp * late
        total += phase * phase
    return 0.5 * total


def main():
    kd = float(sys.argv[1]) if len(sys.argv) > 1 else 9050.0
    print(f"detector slope K_D = {kd:.0f} LSB/rad (per bit), {EVERY_SLOPE * kd:.0f} (every sample)")
    for per_bit in (True, False):
        for bl_t in (0.005, 0.02) if per_bit else (0.005, PULL_BL_T):
            zeta = ZETA if per_bit else PULL_ZETA
            kp, ki = design(bl_t, kd if per_bit else EVERY_SLOPE * kd, per_bit, zeta)
            print(f"{'per bit' if per_bit else 'every sample':>12} B_L*T {bl_t:5.3f}: "
                  f"Kp {kp:10.2f} -> {to_gain(kp)}, Ki {ki:12.1f} -> {to_gain(ki)}")
    for bl_t in (0.005, 0.01, 0.02):
        ratios = [noise_bandwidth(bl_t, zeta, 10) / bl_t for zeta in (ZETA, 1.0)]
        print(f"noise bandwidth with a 10-bit delay at B_L*T {bl_t:5.3f}: {ratios[0]:.3f} (zeta 0.707), "
              f"{ratios[1]:.3f} (zeta 1) times the design")
    for bl_t in (0.005, 0.02):
        kp, ki, k3 = design3(bl_t, kd)
        print(f"{'third order':>12} B_L*T {bl_t:5.3f}: Kp {kp:10.2f} -> {to_gain(kp)}, "
              f"Ki {ki:12.1f} -> {to_gain(ki)}, K3 {k3:12.1f} -> {to_gain(k3)}")


if __name__ == "__main__":
    main()
