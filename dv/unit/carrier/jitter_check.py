#!/usr/bin/env python3
import sys

import numpy as np

import gmsk_model as gm

LOOP_DELAY = 32
ZETA = 1 / np.sqrt(2)


def loop_gains(bl_t, kd, updates_per_bit):
    """Bilinear-transform PI gains per update for a loop of noise bandwidth B_L*T."""
    theta = bl_t / updates_per_bit / (ZETA + 1 / (4 * ZETA))
    den = 1 + 2 * ZETA * theta + theta ** 2
    return 4 * ZETA * theta / den / kd, 4 * theta ** 2 / den / kd


def run(ebn0_db, bl_t, nbits, seed):
    rng = np.random.default_rng(seed)
    c0 = gm.c0_float()
    d, x = gm.gmsk(nbits, rng, ebn0_db)
    ntaps = c0.size
    kd = np.sum(c0 ** 2)
    kp, ki = loop_gains(bl_t, kd, 1)
    ki /= gm.SPS  # the integrator holds a per-sample frequency
    n_smp = x.size
    pending = np.zeros((n_smp + LOOP_DELAY + 1, 2))
    phase = 0.0
    freq = 0.0
    history = np.zeros(ntaps, complex)
    errors = []
    for n in range(n_smp):
        phase += pending[n, 0]
        freq += pending[n, 1]
        history = np.roll(history, 1)
        history[0] = x[n] * np.exp(-1j * phase)
        phase += freq
        y = np.dot(c0, history)
        if n < 20 or (n - 20) % gm.SPS != 0:
            continue
        k = (n - 20) // gm.SPS
        e = y.imag * np.sign(y.real) if k % 2 == 0 else -y.real * np.sign(y.imag)
        pending[n + LOOP_DELAY] += (kp * e, ki * e)
        if n > n_smp // 5:
            # the channel phase is zero, so the NCO phase of the sample is its error
            errors.append(np.angle(np.exp(-1j * (phase - freq))))
    errors = np.unwrap(np.array(errors))
    errors -= np.mean(errors)
    var = np.var(errors)
    return var / (bl_t / 10 ** (ebn0_db / 10))


def main():
    nbits = int(sys.argv[1]) if len(sys.argv) > 1 else 40000
    widths = (0.005, 0.01, 0.02)
    print("phase variance over B_L*T/(Eb/N0), per-bit detector in track")
    print(f"{'Eb/N0 dB':>9}" + "".join(f"{'B_L*T ' + str(w):>14}" for w in widths))
    for ebn0 in (5, 7, 10):
        ratios = [run(ebn0, w, nbits, 11) for w in widths]
        print(f"{ebn0:9d}" + "".join(f"{r:14.2f}" for r in ratios))


if __name__ == "__main__":
    main()
